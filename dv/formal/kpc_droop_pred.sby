[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang kpc_pkg.sv kpc_droop_pred.sv kpc_droop_pred_fv.sv --top kpc_droop_pred_fv
prep -top kpc_droop_pred_fv

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_droop_pred.sv
kpc_droop_pred_fv.sv
