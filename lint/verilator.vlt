`verilator_config

// Assertions name the asynchronous reset in disable iff, which Verilator counts
// as a synchronous use of rst_ni. No flop in the RTL samples a reset as data.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The package carries the complete code and field tables of the interface, and its size helpers take the whole
// configuration struct. Entries that only testbenches or the power and LMP units read stay unused here.
lint_off -rule UNUSEDPARAM -file "*/lnh_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/lnh_pkg.sv"

// The pool's size helpers take the whole configuration struct and read the port and bank counts only.
lint_off -rule UNUSEDSIGNAL -file "*/lnh_buf_pkg.sv" -match "*cfg*"
