SUITE_TOPLEVEL := tb_regs
SUITE_TEST_MODULES := test_regs
SUITE_SOURCES := rtl/pkg/coo_pkg.sv rtl/if/coo_op_if.sv rtl/if/coo_res_if.sv rtl/if/coo_status_if.sv \
	rtl/regs/coo_regs.sv rtl/chk/coo_regs_chk.sv dv/unit/regs/tb_regs.sv
SUITE_PYTHONPATH := dv/unit/regs dv/scripts
SUITE_SEED := 1
