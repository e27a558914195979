SUITE_TOPLEVEL := coo_llc
SUITE_FILELISTS := rtl/coo_llc.f rtl/ram/models.f rtl/coo_llc_chk.f
SUITE_TEST_MODULES := test_top_stress
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/top_stress
SUITE_SEED := 303
SUITE_TIMEOUT := 1200
SUITE_RANDOM_INIT := 1
