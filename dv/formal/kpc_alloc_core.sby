[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 130

[engines]
smtbmc bitwuzla

[script]
read_slang kpc_pkg.sv kpc_bench_pkg.sv kpc_alloc_core.sv kpc_alloc_core_fv.sv --top kpc_alloc_core_fv
prep -top kpc_alloc_core_fv

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_alloc_core.sv
../common/kpc_bench_pkg.sv
kpc_alloc_core_fv.sv
