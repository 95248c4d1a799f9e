`verilator_config

// The assertion macros sample the asynchronous reset in their disable iff clause.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
