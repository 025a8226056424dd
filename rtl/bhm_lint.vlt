`verilator_config
// the package holds constants for every unit, the testbench and software; a unit uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/bhm_pkg.sv"
// the snoop unit's NUM_TRK is the slice's own tracker count and stands in for the package's
lint_off -rule VARHIDDEN -file "*rtl/bhm_snp.sv" -match "*NUM_TRK*"
