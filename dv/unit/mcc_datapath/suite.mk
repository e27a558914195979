SUITE_TOPLEVEL := tb_mcc_datapath
SUITE_TEST_MODULES := test_mcc_datapath
SUITE_SOURCES := rtl/pkg/coo_pkg.sv rtl/mcc/coo_mcc_pkg.sv rtl/if/coo_rdret_if.sv \
	rtl/mcc/if/coo_mcc_done_if.sv rtl/mcc/if/coo_mcc_dp_cmd_if.sv rtl/mcc/if/coo_mcc_rp_dp_if.sv \
	rtl/mcc/if/coo_mcc_dn_if.sv rtl/mcc/if/coo_mcc_event_if.sv rtl/mcc/datapath/coo_mcc_dp_pkg.sv \
	rtl/mcc/datapath/coo_mcc_dp_read.sv rtl/mcc/datapath/coo_mcc_dp_write.sv \
	rtl/mcc/datapath/coo_mcc_datapath.sv rtl/mcc/axi/coo_mcc_axi_master.sv \
	rtl/mcc/chk/coo_mcc_datapath_chk.sv rtl/mcc/chk/coo_mcc_axi_master_chk.sv \
	dv/unit/mcc_datapath/tb_mcc_datapath.sv
SUITE_PYTHONPATH := dv/unit/mcc_datapath
SUITE_RANDOM_INIT := 1
