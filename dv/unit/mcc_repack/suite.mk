SUITE_TOPLEVEL := tb_mcc_repack
SUITE_TEST_MODULES := test_mcc_repack
SUITE_FILELISTS := rtl/ram/models.f
SUITE_SOURCES := rtl/pkg/coo_pkg.sv rtl/mcc/coo_mcc_pkg.sv rtl/mcc/if/coo_mcc_trigger_if.sv \
	rtl/mcc/if/coo_mcc_rp_op_if.sv rtl/mcc/if/coo_mcc_rp_dp_if.sv rtl/mcc/if/coo_mcc_pool_if.sv \
	rtl/mcc/if/coo_mcc_done_if.sv rtl/mcc/if/coo_mcc_ctl_if.sv rtl/mcc/if/coo_mcc_event_if.sv \
	rtl/ram/coo_ram_1p.sv rtl/mcc/repack/coo_mcc_rp_walk.sv rtl/mcc/repack/coo_mcc_repack.sv \
	rtl/mcc/chk/coo_mcc_repack_chk.sv dv/unit/mcc_repack/tb_mcc_repack.sv
SUITE_PYTHONPATH := dv/unit/mcc_repack
