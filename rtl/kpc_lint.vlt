`verilator_config

// Units take the whole register and state structs and read only their own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/kpc_*.sv" -match "*'glob_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kpc_*.sv" -match "*'dom_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kpc_*.sv" -match "*'dom_state_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kpc_*.sv" -match "*'part_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kpc_*.sv" -match "*'sensor_regs_i'*"

// Package constants are shared by the testbench and reduced configurations
lint_off -rule UNUSEDPARAM -file "*rtl/kpc_pkg.sv"
