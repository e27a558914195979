`verilator_config

// The table state, the hazard vectors and the W queue level are wired out to the front end's top
// for the bound checker, which is left out of the product build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/frontend/coo_mcc_frontend.sv" -match "*'w_queue_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/frontend/coo_mcc_frontend.sv" -match "*'state'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/frontend/coo_mcc_frontend.sv" -match "*'valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/frontend/coo_mcc_frontend.sv" -match "*'pending'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/frontend/coo_mcc_frontend.sv" -match "*'line_dep'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/frontend/coo_mcc_frontend.sv" -match "*'id_dep'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/frontend/coo_mcc_frontend.sv" -match "*'ar_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/frontend/coo_mcc_frontend.sv" -match "*'aw_slot'*"

// The result interface names its record after the interface, as the top names its instance.
lint_off -rule VARHIDDEN -file "*rtl/mcc/if/coo_mcc_result_if.sv" -match "*'result'*"

// The address field functions of the package take the whole address and read only their field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/coo_mcc_pkg.sv" -match "*function variable*'addr'*"
