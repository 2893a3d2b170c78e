--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/tb2
+incdir+dv/tests2
dv/tb/kpc_tb_if.sv
dv/tb2/kpc_die_probe_if.sv
dv/tb2/kpc_tb2_pkg.sv
dv/tb2/kpc_tb2.sv
