SUITE_TOPLEVEL := tb_seg_alloc
SUITE_TEST_MODULES := test_seg_alloc
SUITE_SOURCES := rtl/data/coo_seg_alloc.sv rtl/chk/coo_first_fit_ref.sv rtl/chk/coo_seg_alloc_chk.sv dv/unit/seg_alloc/tb_seg_alloc.sv
SUITE_PYTHONPATH := dv/unit/seg_alloc
