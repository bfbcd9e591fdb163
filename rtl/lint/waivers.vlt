`verilator_config

// Assertion disable clauses sample the asynchronous reset, which Verilator counts as a
// synchronous use of a reset net.
lint_off -rule SYNCASYNCNET

// The bank hash and its address use only part of each operand by design.
lint_off -rule UNUSEDSIGNAL -file "*/lrp_pkg.sv" -match "*bank_of*"
lint_off -rule UNUSEDSIGNAL -file "*/lrp_pkg.sv" -match "*addr_of*"
