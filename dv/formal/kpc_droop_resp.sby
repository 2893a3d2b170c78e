[tasks]
level
bound
action
cover

[options]
level: mode prove
bound: mode prove
action: mode prove
cover: mode cover
cover: depth 16

[engines]
level: abc pdr
bound: abc pdr
action: abc pdr
cover: smtbmc yices

[script]
level: read_slang -D KPC_FV_STRETCH_ONLY kpc_pkg.sv kpc_bench_pkg.sv kpc_droop_resp.sv kpc_droop_resp_fv.sv --top kpc_droop_resp_fv
bound: read_slang -D KPC_FV_STRETCH_ONLY -D KPC_FV_BOUND -G StaggerMax=3 kpc_pkg.sv kpc_bench_pkg.sv kpc_droop_resp.sv kpc_droop_resp_fv.sv --top kpc_droop_resp_fv
action: read_slang kpc_pkg.sv kpc_bench_pkg.sv kpc_droop_resp.sv kpc_droop_resp_fv.sv --top kpc_droop_resp_fv
cover: read_slang kpc_pkg.sv kpc_bench_pkg.sv kpc_droop_resp.sv kpc_droop_resp_fv.sv --top kpc_droop_resp_fv
prep -top kpc_droop_resp_fv

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_droop_resp.sv
../common/kpc_bench_pkg.sv
kpc_droop_resp_fv.sv
