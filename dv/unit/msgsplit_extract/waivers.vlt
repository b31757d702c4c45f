`verilator_config
// A unit build uses only part of the shared package.
lint_off -rule UNUSEDPARAM -file "*/kw_pkg.sv"
