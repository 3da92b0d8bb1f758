`verilator_config

// Package sizes serve every unit and the reduced builds, so some are unused in a given unit
lint_off -rule UNUSEDPARAM -file "*/blsu_pkg.sv"

// The assertion macros sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET
