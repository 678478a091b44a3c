`verilator_config

// Package constants are shared by both builds and by units not yet in the HD top, so each build uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/msn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msn_gf_tables_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msn_hd_engine_pkg.sv"
