SUITE_TOPLEVEL := coo_mcc
SUITE_FILELISTS := rtl/coo_mcc.f rtl/ram/models.f rtl/coo_mcc_chk.f
SUITE_TEST_MODULES := test_mcc_plan
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/mcc_plan
SUITE_SEED := 1620
SUITE_TIMEOUT := 1200
SUITE_RANDOM_INIT := 1
