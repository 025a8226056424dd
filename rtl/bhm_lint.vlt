`verilator_config
// the package holds constants for every unit, the testbench and software; a unit uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/bhm_pkg.sv"
