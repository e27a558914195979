# A checker that fails under legal traffic shows only as a nonzero simulator exit of the whole suite,
# so the tests aimed at one checker run in a suite of their own.
SUITE_TOPLEVEL := coo_llc
SUITE_FILELISTS := rtl/coo_llc.f rtl/ram/models.f rtl/coo_llc_chk.f
SUITE_TEST_MODULES := test_top_checkers
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/top_compaction dv/tests/top_checkers
SUITE_SEED := 1717
SUITE_TIMEOUT := 900
SUITE_RANDOM_INIT := 1
