`verilator_config

// The package holds the widths and limits of every configuration, and each
// build reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/mdl_pkg.sv"

// The address helpers of the package take a whole address and return one field.
lint_off -rule UNUSEDSIGNAL -file "*/mdl_pkg.sv" -match "*function variable*'addr'*"

// The assertion macros disable on rst_ni, which Verilator counts as a
// synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
