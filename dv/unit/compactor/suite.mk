SUITE_TOPLEVEL := tb_compactor
SUITE_TEST_MODULES := test_compactor
SUITE_FILELISTS := rtl/ram/models.f
SUITE_SOURCES := rtl/pkg/coo_pkg.sv rtl/if/coo_engine_if.sv rtl/if/coo_op_if.sv rtl/if/coo_res_if.sv \
	rtl/if/coo_bg_if.sv rtl/if/coo_status_if.sv rtl/if/coo_fg_if.sv rtl/if/coo_rdret_if.sv \
	rtl/ram/coo_ram_1p.sv rtl/data/coo_seg_alloc.sv rtl/data/coo_data_bank.sv rtl/data/coo_data_ctrl.sv \
	rtl/data/coo_compact_layout.sv rtl/data/coo_compact_port.sv rtl/data/coo_compact_buf.sv \
	rtl/data/coo_compactor.sv rtl/chk/coo_data_ctrl_chk.sv rtl/chk/coo_compactor_chk.sv \
	dv/unit/compactor/tb_compactor.sv
SUITE_PYTHONPATH := dv/unit/compactor
SUITE_TIMEOUT := 1200
