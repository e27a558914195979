SUITE_TOPLEVEL := coo_llc
SUITE_FILELISTS := rtl/coo_llc.f rtl/ram/models.f rtl/coo_llc_chk.f
SUITE_TEST_MODULES := test_top_own_set
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/top_compaction dv/tests/top_bounds dv/tests/top_own_set
SUITE_SEED := 1010
SUITE_TIMEOUT := 900
SUITE_RANDOM_INIT := 1
# OWN_SET_TRIALS=N searches more stream shapes, OWN_SET_PICK="N ..." runs chosen trials alone
export OWN_SET_TRIALS
export OWN_SET_PICK
