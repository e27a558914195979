SUITE_TOPLEVEL := coo_mcc
SUITE_FILELISTS := rtl/coo_mcc.f rtl/ram/models.f rtl/coo_mcc_chk.f
SUITE_TEST_MODULES := test_mcc_cover
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/mcc_cover
SUITE_SEED := 1614
SUITE_TIMEOUT := 600
SUITE_RANDOM_INIT := 1
