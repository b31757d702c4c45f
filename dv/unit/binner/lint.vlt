`verilator_config

// Package constants are shared with units outside this testbench
lint_off -rule UNUSEDPARAM -file "*rtl/kw_pkg.sv"

// Assertions are disabled by the same reset that clears the flops asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/unit/binner/tb_binner.sv"
