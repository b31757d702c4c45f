`verilator_config

// Package constants are shared with units outside this testbench
lint_off -rule UNUSEDPARAM -file "*rtl/kw_pkg.sv"

// Assertions are disabled by the same reset that clears the flops asynchronously. The warning
// names the reset port of whichever unit Verilator reaches first.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'*"
