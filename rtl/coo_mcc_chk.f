// front end
// metadata pipeline
// data path and AXI master
// repack engine and allocator
rtl/mcc/chk/coo_mcc_repack_chk.sv
rtl/mcc/chk/coo_mcc_al_list_chk.sv
rtl/mcc/chk/coo_mcc_alloc_chk.sv
// registers
