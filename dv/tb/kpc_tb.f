--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/tests
dv/tb/kpc_tb_if.sv
dv/tb/kpc_env_pkg.sv
dv/tb/kpc_tb.sv
