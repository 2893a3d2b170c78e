[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang kpc_pkg.sv kpc_bench_pkg.sv kpc_alloc_dom.sv kpc_alloc_dom_fv.sv --top kpc_alloc_dom_fv
prep -top kpc_alloc_dom_fv
# Free every product: the cap must hold whatever the multipliers return
cutpoint t:$mul
opt_clean

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_alloc_dom.sv
../common/kpc_bench_pkg.sv
kpc_alloc_dom_fv.sv
