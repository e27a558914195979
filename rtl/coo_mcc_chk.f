// Cooma-MCC checkers, simulation only.
// front end
rtl/mcc/chk/coo_mcc_frontend_chk.sv
// metadata pipeline
// data path and AXI master
// repack engine and allocator
// registers
