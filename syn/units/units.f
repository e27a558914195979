syn/units/coo_frontend_flat.sv
syn/units/coo_tag_pipe_flat.sv
syn/units/coo_compactor_flat.sv
syn/units/coo_data_ctrl_flat.sv
syn/units/coo_decompressor_flat.sv
syn/units/coo_compress_unit_flat.sv
syn/units/coo_mshr_flat.sv
syn/units/coo_wb_buf_flat.sv
syn/units/coo_axi_master_flat.sv
syn/units/coo_regs_flat.sv
