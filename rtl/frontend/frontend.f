rtl/frontend/coo_fe_pkg.sv
rtl/frontend/coo_fe_age.sv
rtl/frontend/coo_fe_retry.sv
rtl/frontend/coo_fe_intake.sv
rtl/frontend/coo_fe_wbuf.sv
rtl/frontend/coo_fe_rret.sv
rtl/frontend/coo_fe_commit.sv
rtl/frontend/coo_fe_issue.sv
rtl/frontend/coo_fe_deps.sv
rtl/frontend/coo_fe_bret.sv
rtl/frontend/coo_fe_table.sv
rtl/frontend/coo_frontend.sv
