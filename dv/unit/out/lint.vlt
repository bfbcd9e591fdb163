`verilator_config
// The shared package serves every unit, so this unit leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*/lrp_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/lrp_pkg.sv"
