rtl/pkg/coo_pkg.sv
rtl/mcc/coo_mcc_pkg.sv
rtl/mcc/if/coo_mcc_lookup_if.sv
rtl/mcc/if/coo_mcc_result_if.sv
rtl/mcc/if/coo_mcc_dp_cmd_if.sv
rtl/mcc/if/coo_mcc_trigger_if.sv
rtl/mcc/if/coo_mcc_rp_op_if.sv
rtl/mcc/if/coo_mcc_pool_if.sv
rtl/mcc/if/coo_mcc_dn_if.sv
rtl/mcc/if/coo_mcc_ctl_if.sv
rtl/mcc/if/coo_mcc_event_if.sv
rtl/ram/coo_ram_1r1w.sv
