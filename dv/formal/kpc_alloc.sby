[tasks]
prove

[options]
prove: mode prove
prove: depth 45

[engines]
prove: smtbmc bitwuzla

[script]
read_slang kpc_pkg.sv kpc_alloc_search.sv kpc_alloc_claim.sv kpc_alloc_core.sv kpc_alloc_dom.sv kpc_alloc.sv kpc_alloc_fv.sv --top kpc_alloc_fv
prep -top kpc_alloc_fv
# Free every product: conservation must hold whatever the multipliers return
cutpoint t:$mul
opt_clean

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_alloc_search.sv
../../rtl/kpc_alloc_claim.sv
../../rtl/kpc_alloc_core.sv
../../rtl/kpc_alloc_dom.sv
../../rtl/kpc_alloc.sv
kpc_alloc_fv.sv
