rtl/pkg/coo_pkg.sv
rtl/if/coo_op_if.sv
rtl/if/coo_res_if.sv
rtl/if/coo_fg_if.sv
rtl/if/coo_mshr_if.sv
rtl/if/coo_wb_if.sv
rtl/if/coo_engine_if.sv
rtl/if/coo_status_if.sv
rtl/ram/coo_ram_1r1w.sv
rtl/data/coo_seg_alloc.sv
