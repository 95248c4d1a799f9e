`verilator_config

// The assertion macros sample the asynchronous reset in their disable iff clause.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// Package constants are shared by every unit and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*npa_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*npa_tfm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*npa_txc_pkg.sv"
