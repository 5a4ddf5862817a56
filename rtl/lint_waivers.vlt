`verilator_config

// The package holds the constants of every unit, and each build reads only some.
lint_off -rule UNUSEDPARAM -file "*sol_pkg.sv"
