rtl/mcc/frontend/coo_mcc_fe_pkg.sv
rtl/mcc/frontend/coo_mcc_fe_age.sv
rtl/mcc/frontend/coo_mcc_fe_intake.sv
rtl/mcc/frontend/coo_mcc_fe_table.sv
rtl/mcc/frontend/coo_mcc_fe_issue.sv
rtl/mcc/frontend/coo_mcc_fe_comp.sv
rtl/mcc/frontend/coo_mcc_fe_rret.sv
rtl/mcc/frontend/coo_mcc_fe_bret.sv
rtl/mcc/frontend/coo_mcc_frontend.sv
