`verilator_config

// The address field functions take the whole address and read only their own field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/coo_mcc_pkg.sv" -match "*function variable*'addr'*"
