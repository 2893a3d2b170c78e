[tasks]
order
active
kept
order2
active2_0
active2_1
kept2_0
kept2_1
cover

[options]
order: mode prove
order: depth 1
active: mode prove
active: depth 1
kept: mode prove
kept: depth 1
order2: mode prove
order2: depth 1
active2_0: mode prove
active2_0: depth 1
active2_1: mode prove
active2_1: depth 1
kept2_0: mode prove
kept2_0: depth 1
kept2_1: mode prove
kept2_1: depth 1
cover: mode cover
cover: depth 20

[engines]
order: smtbmc --stbv bitwuzla
active: smtbmc --stbv bitwuzla
kept: smtbmc --stbv bitwuzla
order2: smtbmc --stbv bitwuzla
active2_0: smtbmc --stbv bitwuzla
active2_1: smtbmc --stbv bitwuzla
kept2_0: smtbmc --stbv bitwuzla
kept2_1: smtbmc --stbv bitwuzla
cover: smtbmc yices

[script]
order: read_slang -D KPC_FV_ORDER kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
active: read_slang -D KPC_FV_ACTIVE kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
kept: read_slang -D KPC_FV_KEPT kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
order2: read_slang -D KPC_FV_ORDER -G NumDom=2 kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
active2_0: read_slang -D KPC_FV_ACTIVE -G NumDom=2 -G CheckDom=0 kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
active2_1: read_slang -D KPC_FV_ACTIVE -G NumDom=2 -G CheckDom=1 kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
kept2_0: read_slang -D KPC_FV_KEPT -G NumDom=2 -G CheckDom=0 kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
kept2_1: read_slang -D KPC_FV_KEPT -G NumDom=2 -G CheckDom=1 kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
cover: read_slang kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
prep -top kpc_dvfs_seq_fv

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_dvfs_fsm.sv
../../rtl/kpc_dvfs_seq.sv
kpc_dvfs_seq_fv.sv
