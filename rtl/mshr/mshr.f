rtl/mshr/coo_mshr_arb.sv
rtl/mshr/coo_mshr_install.sv
rtl/mshr/coo_mshr.sv
rtl/mshr/coo_wb_buf.sv
rtl/mshr/coo_axi_master.sv
