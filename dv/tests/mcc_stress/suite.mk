SUITE_TOPLEVEL := coo_mcc
SUITE_FILELISTS := rtl/coo_mcc.f rtl/ram/models.f rtl/coo_mcc_chk.f
SUITE_TEST_MODULES := test_mcc_stress
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/mcc_stress
SUITE_SEED := 1613
SUITE_TIMEOUT := 600
SUITE_RANDOM_INIT := 1

# STRESS_SCALE=N multiplies the requests and rounds of every test. Runs above 1 need SUITE_TIMEOUT raised.
STRESS_SCALE ?= 1
export COO_STRESS_SCALE := $(STRESS_SCALE)
