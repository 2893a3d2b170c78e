// Coverage scope

`verilator_config

// Keep line and branch points to the RTL; cover groups and cover properties stay
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
