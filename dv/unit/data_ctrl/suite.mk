SUITE_TOPLEVEL := tb_data_ctrl
SUITE_TEST_MODULES := test_data_ctrl
SUITE_FILELISTS := rtl/ram/models.f
SUITE_SOURCES := rtl/pkg/coo_pkg.sv rtl/if/coo_fg_if.sv rtl/if/coo_bg_if.sv rtl/if/coo_rdret_if.sv \
	rtl/ram/coo_ram_1p.sv rtl/data/coo_data_bank.sv rtl/data/coo_data_ctrl.sv \
	rtl/chk/coo_data_ctrl_chk.sv dv/unit/data_ctrl/tb_data_ctrl.sv
SUITE_PYTHONPATH := dv/unit/data_ctrl
SUITE_RANDOM_INIT := 1
