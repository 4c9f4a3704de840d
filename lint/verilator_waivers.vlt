// Lint waivers for Verilator, each with its reason above it
`verilator_config

// The assertion macros disable their properties on rst_ni, which Verilator
// counts as a synchronous use of the asynchronous reset. No flop samples it.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// Package constants and helper functions are shared by all units, and no single unit or build uses every one
lint_off -rule UNUSEDPARAM -file "*sfl_pkg.sv"
