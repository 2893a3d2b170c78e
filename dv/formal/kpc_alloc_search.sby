[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang kpc_pkg.sv kpc_bench_pkg.sv kpc_alloc_search.sv kpc_alloc_search_fv.sv --top kpc_alloc_search_fv
prep -top kpc_alloc_search_fv

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_alloc_search.sv
../common/kpc_bench_pkg.sv
kpc_alloc_search_fv.sv
