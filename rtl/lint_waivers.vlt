`verilator_config

// Only the formal proofs of the lookup path read these two stages.
lint_off -rule UNUSEDPARAM -file "*sol_pkg.sv" -match "*'STG_MATCH'"
lint_off -rule UNUSEDPARAM -file "*sol_pkg.sv" -match "*'STG_AD_DATA'"

// The counter id helper reads only the id bits of its argument.
lint_off -rule UNUSEDSIGNAL -file "*sol_pkg.sv" -match "*function variable*'ad'*"
