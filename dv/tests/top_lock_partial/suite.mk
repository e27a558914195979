SUITE_TOPLEVEL := coo_llc
SUITE_FILELISTS := rtl/coo_llc.f rtl/ram/models.f rtl/coo_llc_chk.f
SUITE_TEST_MODULES := test_top_lock_partial
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/top_compaction dv/tests/top_bounds dv/tests/top_lock_partial
SUITE_SEED := 1212
SUITE_TIMEOUT := 600
SUITE_RANDOM_INIT := 1
