`verilator_config

// Package constants are shared by every unit, and a build need not use them all.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The address field functions take the whole address and read only their own field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/coo_pkg.sv" -match "*function variable*'addr'*"


// The access announced a cycle ahead is decoded for the sub-arrays only, and the destination
// of its read return is taken from the access itself.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/coo_fg_if.sv" -match "*'next_req'*"
