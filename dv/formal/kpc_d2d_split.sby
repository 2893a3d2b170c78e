[tasks]
cut
unmet
met
cover

[options]
cut: mode prove
cut: depth 19
unmet: mode prove
unmet: depth 18
met: mode prove
met: depth 18
cover: mode cover
cover: depth 24

[engines]
cut: smtbmc yices
unmet: smtbmc yices
met: smtbmc yices
cover: smtbmc yices

[script]
cut: read_slang -D KPC_FV_CUT -G Width=5 -G WeightWidth=3 kpc_pkg.sv kpc_d2d_split.sv kpc_d2d_split_fv.sv --top kpc_d2d_split_fv
unmet: read_slang -D KPC_FV_UNMET -G Width=4 -G WeightWidth=2 kpc_pkg.sv kpc_d2d_split.sv kpc_d2d_split_fv.sv --top kpc_d2d_split_fv
met: read_slang -D KPC_FV_MET -G Width=4 -G WeightWidth=2 kpc_pkg.sv kpc_d2d_split.sv kpc_d2d_split_fv.sv --top kpc_d2d_split_fv
cover: read_slang -G Width=4 -G WeightWidth=2 kpc_pkg.sv kpc_d2d_split.sv kpc_d2d_split_fv.sv --top kpc_d2d_split_fv
prep -top kpc_d2d_split_fv

[files]
../../rtl/kpc_pkg.sv
../../rtl/kpc_d2d_split.sv
kpc_d2d_split_fv.sv
