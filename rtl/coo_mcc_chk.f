// front end
// metadata pipeline
// data path and AXI master
rtl/mcc/chk/coo_mcc_datapath_chk.sv
rtl/mcc/chk/coo_mcc_axi_master_chk.sv
// repack engine and allocator
// registers
