`verilator_config

// Assertion disable clauses sample the asynchronous reset, which Verilator counts as a
// synchronous use of a reset net.
lint_off -rule SYNCASYNCNET

// The bank hash and its address use only part of each operand by design.
lint_off -rule UNUSEDSIGNAL -file "*/lrp_pkg.sv" -match "*bank_of*"
lint_off -rule UNUSEDSIGNAL -file "*/lrp_pkg.sv" -match "*addr_of*"

// The injection mask reads only the bit fields of the request.
lint_off -rule UNUSEDSIGNAL -file "*/lrp_pkg.sv" -match "*'inject'*"

// The bounds of a packed frame are checked by the testbenches, and the packer derives its own
// bound from its parameters, which the reduced proof sizes change.
lint_off -rule UNUSEDPARAM -file "*/lrp_pkg.sv" -match "*PackedM*Beats*"
