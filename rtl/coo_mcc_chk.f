// Cooma-MCC checkers, simulation only.
// front end
rtl/mcc/chk/coo_mcc_frontend_chk.sv
// metadata pipeline
rtl/mcc/chk/coo_mcc_meta_chk.sv
// data path and AXI master
rtl/mcc/chk/coo_mcc_datapath_chk.sv
rtl/mcc/chk/coo_mcc_axi_master_chk.sv
// repack engine and allocator
rtl/mcc/chk/coo_mcc_repack_chk.sv
rtl/mcc/chk/coo_mcc_al_list_chk.sv
rtl/mcc/chk/coo_mcc_alloc_chk.sv
// registers
rtl/mcc/chk/coo_mcc_regs_chk.sv
