# Equivalence of row M15 under the allocator's environment, in two proofs.
# Task invariant proves on the original allocator that the core stage's
# sweep is never valid in a strobe cycle. Task step shows that from any
# state meeting the invariants, the original and the mutant make the same
# next state and outputs, with the registers cut and shared between them.
[tasks]
invariant
step

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS @GOLD@/rtl/kpc_pkg.sv @GOLD@/rtl/kpc_alloc_search.sv @GOLD@/rtl/kpc_alloc_claim.sv @GOLD@/rtl/kpc_alloc_core.sv @GOLD@/rtl/kpc_alloc_dom.sv @GOLD@/rtl/kpc_alloc.sv @GOLD@/dv/mutants/equiv/kpc_alloc_equiv.sv --top kpc_alloc_equiv
prep -flatten -top kpc_alloc_equiv
# Out-of-range reads of the reduced size read 0, as in Verilator
setundef -zero
step: chformal -assert2assume
step: rename kpc_alloc_equiv gold
step: design -stash gold

step: read_slang -D SYNTHESIS @GATE@/rtl/kpc_pkg.sv @GATE@/rtl/kpc_alloc_search.sv @GATE@/rtl/kpc_alloc_claim.sv @GATE@/rtl/kpc_alloc_core.sv @GATE@/rtl/kpc_alloc_dom.sv @GATE@/rtl/kpc_alloc.sv @GOLD@/dv/mutants/equiv/kpc_alloc_equiv.sv --top kpc_alloc_equiv
step: prep -flatten -top kpc_alloc_equiv
step: setundef -zero
step: chformal -assert2assume
step: rename kpc_alloc_equiv gate
step: design -stash gate

# Cut every register into a shared input and a compared output
step: design -copy-from gold -as gold gold
step: design -copy-from gate -as gate gate
step: expose -dff -cut gold gate
# Start both register copies equal; only their next values are checked
step: setundef -zero -init gold gate
step: miter -equiv -flatten -make_assert gold gate miter
step: hierarchy -top miter
step: opt -fast
