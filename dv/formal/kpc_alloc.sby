[tasks]
phases
serial
surplus
prove
cover

[options]
phases: mode prove
phases: depth 1
serial: mode prove
serial: depth 1
surplus: mode prove
surplus: depth 1
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 50

[engines]
phases: smtbmc --stbv yices
serial: smtbmc yices
surplus: smtbmc yices
prove: smtbmc --stbv yices
cover: smtbmc --stbv yices

[script]
phases: read_slang -D KPC_FV_PHASES kpc_pkg.sv kpc_bench_pkg.sv kpc_alloc_search_stub.sv kpc_alloc_core_stub.sv kpc_alloc_dom_stub.sv kpc_alloc_claim.sv kpc_alloc.sv kpc_alloc_fv.sv --top kpc_alloc_fv
serial: read_slang -D KPC_FV_SERIAL kpc_pkg.sv kpc_bench_pkg.sv kpc_alloc_search_stub.sv kpc_alloc_core_stub.sv kpc_alloc_dom_stub.sv kpc_alloc_claim.sv kpc_alloc.sv kpc_alloc_fv.sv --top kpc_alloc_fv
surplus: read_slang -D KPC_FV_SURPLUS kpc_pkg.sv kpc_bench_pkg.sv kpc_alloc_search_stub.sv kpc_alloc_core_stub.sv kpc_alloc_dom_stub.sv kpc_alloc_claim.sv kpc_alloc.sv kpc_alloc_fv.sv --top kpc_alloc_fv
prove: read_slang -D KPC_FV_PARTITION kpc_pkg.sv kpc_bench_pkg.sv kpc_alloc_search_stub.sv kpc_alloc_core_stub.sv kpc_alloc_dom_stub.sv kpc_alloc_claim.sv kpc_alloc.sv kpc_alloc_fv.sv --top kpc_alloc_fv
cover: read_slang kpc_pkg.sv kpc_bench_pkg.sv kpc_alloc_search_stub.sv kpc_alloc_core_stub.sv kpc_alloc_dom_stub.sv kpc_alloc_claim.sv kpc_alloc.sv kpc_alloc_fv.sv --top kpc_alloc_fv
prep -top kpc_alloc_fv
# Replace the search, core and domain stages by their contracts
cutpoint -blackbox
# Free every product: conservation must hold whatever the multipliers return
cutpoint t:$mul
opt_clean

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_alloc_claim.sv
../../rtl/kpc_alloc.sv
../common/kpc_bench_pkg.sv
kpc_alloc_search_stub.sv
kpc_alloc_core_stub.sv
kpc_alloc_dom_stub.sv
kpc_alloc_fv.sv
