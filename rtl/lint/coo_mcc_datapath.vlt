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


// A completing write's page is read by the drain check from the table, not at its response.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/datapath/coo_mcc_dp_write.sv" -match "*'resp_info'*"

// The master's client arrays have a fourth slot for the unused client code, tied idle, so a
// client field never indexes past an array. Its grant goes nowhere.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/axi/coo_mcc_axi_master.sv" -match "*Bits of signal are not used: '*_grant'*"
