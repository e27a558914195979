SUITE_TOPLEVEL := coo_llc
SUITE_FILELISTS := rtl/coo_llc.f rtl/ram/models.f rtl/coo_llc_chk.f
SUITE_TEST_MODULES := test_top_capacity
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/top_capacity
SUITE_SEED := 808
SUITE_TIMEOUT := 2400
SUITE_RANDOM_INIT := 1
