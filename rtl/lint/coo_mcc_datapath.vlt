`verilator_config

// The burst helpers take the whole address and read only the bits of their own field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/datapath/coo_mcc_dp_pkg.sv" -match "*function variable*'addr'*"

// The controller's address field functions read only their own field of the address.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/coo_mcc_pkg.sv" -match "*function variable*'addr'*"

// The master makes WLAST from the granted burst length. A client's own w_last is compared with
// that length in the master's bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/if/coo_mcc_dn_if.sv" -match "*'w_last'*"

// Reads use the lower half of the local ID space, so the top ID bit of a returning beat is
// always zero. The bound checker asserts that.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/datapath/coo_mcc_dp_read.sv" -match "*'r_id'*"

// A completing command's page is read by the drain check from the table, not at completion.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/datapath/coo_mcc_dp_read.sv" -match "*'beat_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/datapath/coo_mcc_dp_write.sv" -match "*'resp_info'*"
