`verilator_config

// Assertions name the asynchronous reset in disable iff, which Verilator counts
// as a synchronous use of rst_ni. No flop in the RTL samples a reset as data.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
