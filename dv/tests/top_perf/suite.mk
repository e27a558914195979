SUITE_TOPLEVEL := coo_llc
SUITE_FILELISTS := rtl/coo_llc.f rtl/ram/models.f rtl/coo_llc_chk.f
SUITE_TEST_MODULES := test_top_perf
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/top_compaction dv/tests/top_perf
SUITE_SEED := 404
SUITE_TIMEOUT := 900
SUITE_RANDOM_INIT := 1
