SUITE_TOPLEVEL := tb_mcc_regs
SUITE_TEST_MODULES := test_mcc_regs
SUITE_SOURCES := rtl/pkg/coo_pkg.sv rtl/mcc/coo_mcc_pkg.sv rtl/mcc/if/coo_mcc_ctl_if.sv \
	rtl/mcc/if/coo_mcc_fl_regs_if.sv rtl/mcc/if/coo_mcc_event_if.sv rtl/mcc/regs/coo_mcc_regs.sv \
	rtl/mcc/chk/coo_mcc_regs_chk.sv dv/unit/mcc_regs/tb_mcc_regs.sv
SUITE_PYTHONPATH := dv/unit/mcc_regs dv/scripts
SUITE_SEED := 1
