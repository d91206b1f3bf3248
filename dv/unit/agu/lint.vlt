`verilator_config
// The shared package holds constants for every unit
lint_off -rule UNUSEDPARAM -file "*/hii_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/hii_pkg.sv"
