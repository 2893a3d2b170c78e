--timescale 1ps/1ps
+incdir+dv/tb_reduced
syn/kpc_top_pnr.sv
dv/tb_reduced/kpc_reduced_tb.sv
