SUITE_TOPLEVEL := tb_mcc_meta
SUITE_TEST_MODULES := test_mcc_meta
SUITE_FILELISTS := dv/unit/mcc_md_pipe/mcc_meta.f rtl/ram/models.f rtl/mcc/meta/meta.f
SUITE_SOURCES := rtl/mcc/chk/coo_mcc_meta_chk.sv dv/unit/mcc_md_pipe/tb_mcc_meta.sv
SUITE_PYTHONPATH := dv/unit/mcc_md_pipe
SUITE_SEED := 1
SUITE_RANDOM_INIT := 1
