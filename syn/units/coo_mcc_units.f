syn/units/coo_mcc_meta_flat.sv
syn/units/coo_mcc_frontend_flat.sv
syn/units/coo_mcc_repack_flat.sv
syn/units/coo_mcc_datapath_flat.sv
syn/units/coo_mcc_alloc_flat.sv
syn/units/coo_mcc_axi_master_flat.sv
syn/units/coo_mcc_regs_flat.sv
syn/units/coo_compressor_flat.sv
syn/units/coo_decompressor_flat.sv
