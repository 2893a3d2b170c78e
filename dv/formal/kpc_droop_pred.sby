[tasks]
prove
rules
cover

[options]
prove: mode prove
rules: mode prove
rules: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
rules: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang kpc_pkg.sv kpc_bench_pkg.sv kpc_droop_pred.sv kpc_droop_pred_fv.sv --top kpc_droop_pred_fv
rules: read_slang -D KPC_FV_RULES kpc_pkg.sv kpc_bench_pkg.sv kpc_droop_pred.sv kpc_droop_pred_fv.sv --top kpc_droop_pred_fv
cover: read_slang kpc_pkg.sv kpc_bench_pkg.sv kpc_droop_pred.sv kpc_droop_pred_fv.sv --top kpc_droop_pred_fv
prep -top kpc_droop_pred_fv

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_droop_pred.sv
../common/kpc_bench_pkg.sv
kpc_droop_pred_rules.svh
kpc_droop_pred_fv.sv
