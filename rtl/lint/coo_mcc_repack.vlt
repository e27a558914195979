`verilator_config

// The allocator reads only the enable of the controller's configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/alloc/coo_mcc_alloc.sv" -match "*'cfg'*"

// The address field functions of the package take the whole address and read only their own field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/coo_mcc_pkg.sv" -match "*function variable*'addr'*"

// The top names the trigger interface instance after the engine's port, which is also the name of the
// interface's own trigger field.
lint_off -rule VARHIDDEN -file "*rtl/mcc/if/coo_mcc_trigger_if.sv" -match "*'trigger'*"
