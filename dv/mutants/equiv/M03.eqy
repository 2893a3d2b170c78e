# Equivalence of row M03: the domain maximum takes an equal level again
[gold]
read_slang @GOLD@/rtl/kpc_pkg.sv @GOLD@/rtl/kpc_droop_resp.sv --top kpc_droop_resp -D SYNTHESIS
prep -top kpc_droop_resp

[gate]
read_slang @GATE@/rtl/kpc_pkg.sv @GATE@/rtl/kpc_droop_resp.sv --top kpc_droop_resp -D SYNTHESIS
prep -top kpc_droop_resp

[strategy sat]
use sat
depth 2
