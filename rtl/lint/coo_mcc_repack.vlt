`verilator_config

// The allocator reads only the enable of the controller's configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/alloc/coo_mcc_alloc.sv" -match "*'cfg'*"

// The address field functions of the package take the whole address and read only their own field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/coo_mcc_pkg.sv" -match "*function variable*'addr'*"
