// Verilator waivers, each with its reason
`verilator_config

// Package constants serve many units and no build uses every one
lint_off -rule UNUSEDPARAM -file "*/rtl/hfs_pkg.sv"
