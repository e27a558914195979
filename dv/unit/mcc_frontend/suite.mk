SUITE_TOPLEVEL := tb_mcc_frontend
SUITE_TEST_MODULES := test_mcc_frontend
SUITE_FILELISTS := dv/unit/mcc_frontend/mcc_frontend.f rtl/ram/models.f rtl/mcc/frontend/frontend.f
SUITE_SOURCES := rtl/mcc/chk/coo_mcc_frontend_chk.sv dv/unit/mcc_frontend/tb_mcc_frontend.sv
SUITE_PYTHONPATH := dv/unit/mcc_frontend
SUITE_SEED := 1
SUITE_RANDOM_INIT := 1
