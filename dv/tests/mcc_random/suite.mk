SUITE_TOPLEVEL := coo_mcc
SUITE_FILELISTS := rtl/coo_mcc.f rtl/ram/models.f rtl/coo_mcc_chk.f
SUITE_TEST_MODULES := test_mcc_random
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/mcc_random
SUITE_SEED := 1609
SUITE_TIMEOUT := 600
SUITE_RANDOM_INIT := 1

# CI runs these seeds. RANDOM_SEEDS="4 5 6" and RANDOM_REQUESTS=N on the make command line run others.
RANDOM_SEEDS ?= 1 2 3
RANDOM_REQUESTS ?= 1500
export COO_RANDOM_SEEDS := $(RANDOM_SEEDS)
export COO_RANDOM_REQUESTS := $(RANDOM_REQUESTS)
