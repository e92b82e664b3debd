`verilator_config

// Assertions name the reset in their disable condition, which Verilator counts as a synchronous
// use. No flop takes the reset synchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*/cct_rst_sync.sv" -match "*chain_q*"

// The package holds the constants of both builds and of the jet and sum release, and cfg_ok reads
// only the fields that have limits.
lint_off -rule UNUSEDPARAM -file "*/cct_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cct_pkg.sv" -match "*'cfg'*"

// The last pass streams into the queue, which needs no seam row from it.
lint_off -rule UNUSEDSIGNAL -file "*/cct_top.sv" -match "*'pass_seam'*"
