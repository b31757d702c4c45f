`verilator_config

// The package holds constants for every unit, and this testbench builds two of them.
lint_off -rule UNUSEDPARAM -file "*/kw_pkg.sv"

// The units reset asynchronously and their assertions name the same reset in disable iff.
lint_off -rule SYNCASYNCNET -file "*/tb_state.sv"
