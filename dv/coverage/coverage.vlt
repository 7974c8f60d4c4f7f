`verilator_config

// Coverage points of the design only; covergroups in the testbenches still count
coverage_off -file "*dv/*"
