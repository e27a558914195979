# The woken-request stream of top_bounds on the slice built at the layout's 512 sets.
SUITE_TOPLEVEL := coo_llc
SUITE_FILELISTS := rtl/coo_llc.f rtl/ram/models.f rtl/coo_llc_chk.f
SUITE_DEFINES := COO_SET_W=$(PNR_SET_W)
SUITE_TEST_MODULES := test_top_bounds_512
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/top_compaction dv/tests/top_bounds dv/tests/top_bounds_512
SUITE_SEED := 1010
SUITE_TIMEOUT := 900
SUITE_RANDOM_INIT := 1
export COO_SET_W := $(PNR_SET_W)
