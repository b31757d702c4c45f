`verilator_config

// The package holds the configuration of every build, and each build elaborates one of them.
lint_off -rule UNUSEDPARAM -file "*rtl/kw_pkg.sv" -match "*'KW_CFG*'"

// The reset synchronizer's assertions sample the raw reset on the clock to check the release.
lint_off -rule SYNCASYNCNET -file "*rtl/kw_top.sv" -match "*'rst_n'*"
