[tasks]
prove
prove2
cover

[options]
prove: mode prove
# The one-domain set is already 2-inductive, and depth 3 closed fastest
prove: depth 3
prove2: mode prove
prove2: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
prove2: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
prove2: read_slang -G NumDom=2 kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
cover: read_slang kpc_pkg.sv kpc_dvfs_fsm.sv kpc_dvfs_seq.sv kpc_dvfs_seq_fv.sv --top kpc_dvfs_seq_fv
prep -top kpc_dvfs_seq_fv

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_dvfs_fsm.sv
../../rtl/kpc_dvfs_seq.sv
kpc_dvfs_seq_fv.sv
