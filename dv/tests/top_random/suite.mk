SUITE_TOPLEVEL := coo_llc
SUITE_FILELISTS := rtl/coo_llc.f rtl/ram/models.f rtl/coo_llc_chk.f
SUITE_TEST_MODULES := test_top_random
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/top_random
SUITE_SEED := 1414
SUITE_TIMEOUT := 1200
SUITE_RANDOM_INIT := 1

# CI runs these seeds of each footprint. RANDOM_SEEDS="4 5 6" and RANDOM_REQUESTS=N run others.
RANDOM_SEEDS ?= 1 2 3
RANDOM_REQUESTS ?= 3000
export COO_RANDOM_SEEDS := $(RANDOM_SEEDS)
export COO_RANDOM_REQUESTS := $(RANDOM_REQUESTS)
