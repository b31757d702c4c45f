`verilator_config

// The package holds constants for every unit, and this testbench builds one of them.
lint_off -rule UNUSEDPARAM -file "*/kw_pkg.sv"

// The unit resets asynchronously and its assertions name the same reset in disable iff.
lint_off -rule SYNCASYNCNET -file "*/tb_arbiter.sv"


// Model records are filled through class handles, which Verilator does not follow.
lint_off -rule UNDRIVEN -file "*/kw_merge.svh"
