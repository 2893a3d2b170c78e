--timescale 1ps/1ps
+incdir+dv/tb_reduced
+incdir+dv/tb
syn/kpc_top_pnr.sv
dv/tb_reduced/kpc_reduced_tb.sv
