// front end
// metadata pipeline
// data path and AXI master
// repack engine and allocator
// registers
rtl/mcc/chk/coo_mcc_regs_chk.sv
