+define+KPC_PWR_PROBE
+incdir+dv/ref
dv/ref/kpc_pwr_probe_if.sv
dv/ref/kpc_ref_pkg.sv
dv/ref/kpc_pwr_probe.sv
dv/ref/kpc_ind_probe_if.sv
dv/ref/kpc_ind_pkg.sv
dv/ref/kpc_ind_probe.sv
dv/ref/kpc_ind_force.sv
