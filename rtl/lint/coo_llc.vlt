`verilator_config

// Package constants are shared by every unit, and a build need not use them all.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/coo_pkg.sv"
