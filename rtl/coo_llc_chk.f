rtl/chk/coo_axi_master_chk.sv
rtl/chk/coo_compactor_chk.sv
rtl/chk/coo_compressor_chk.sv
rtl/chk/coo_data_ctrl_chk.sv
rtl/chk/coo_decompressor_chk.sv
rtl/chk/coo_first_fit_ref.sv
rtl/chk/coo_first_fit_chk.sv
rtl/chk/coo_frontend_chk.sv
rtl/chk/coo_mshr_chk.sv
rtl/chk/coo_regs_chk.sv
rtl/chk/coo_seg_alloc_chk.sv
rtl/chk/coo_tag_pipe_chk.sv
rtl/chk/coo_wb_buf_chk.sv
