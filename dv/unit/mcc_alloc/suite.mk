SUITE_TOPLEVEL := tb_mcc_alloc
SUITE_TEST_MODULES := test_mcc_alloc
SUITE_SOURCES := rtl/pkg/coo_pkg.sv rtl/mcc/coo_mcc_pkg.sv rtl/mcc/if/coo_mcc_pool_if.sv \
	rtl/mcc/if/coo_mcc_fl_regs_if.sv rtl/mcc/if/coo_mcc_dn_if.sv rtl/mcc/if/coo_mcc_ctl_if.sv \
	rtl/mcc/if/coo_mcc_event_if.sv rtl/mcc/alloc/coo_mcc_al_list.sv rtl/mcc/alloc/coo_mcc_al_port.sv \
	rtl/mcc/alloc/coo_mcc_alloc.sv rtl/mcc/chk/coo_mcc_al_list_chk.sv rtl/mcc/chk/coo_mcc_alloc_chk.sv \
	dv/unit/mcc_alloc/tb_mcc_alloc.sv
SUITE_PYTHONPATH := dv/unit/mcc_alloc
