`verilator_config

// The package serves every unit, so a unit linted on its own leaves most of its
// parameters unused
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// Package functions take the whole configuration struct and read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*_pkg.sv"

