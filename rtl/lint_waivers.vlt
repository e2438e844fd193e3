`verilator_config
// the clock gate latch is the intended storage element of the gate
lint_off -rule LATCH -file "*/alr_clk_gate.sv"
// package constants are shared by every unit and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*/alr_pkg.sv"
// the flag that starts the ram checks is simulation-only and starts from its declared value
lint_off -rule PROCASSINIT -file "*/alr_ram_sp.sv" -match "*checked_r*"
