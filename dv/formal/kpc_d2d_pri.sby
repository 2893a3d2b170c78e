[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang kpc_pkg.sv kpc_d2d_split.sv kpc_d2d_pri.sv kpc_d2d_pri_fv.sv --top kpc_d2d_pri_fv
prep -top kpc_d2d_pri_fv
# Free the split's state and results: the primary must be safe whenever and whatever it returns
cutpoint w:u_dut.u_split.state_q w:u_dut.u_split.done_q w:u_dut.u_split.share_q w:u_dut.u_split.band_lo_q w:u_dut.u_split.band_hi_q w:u_dut.u_split.fit_q
opt_clean

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_d2d_split.sv
../../rtl/kpc_d2d_pri.sv
kpc_d2d_pri_fv.sv
