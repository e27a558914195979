rtl/pkg/coo_pkg.sv
rtl/mcc/coo_mcc_pkg.sv
rtl/if/coo_rdret_if.sv
rtl/if/coo_line_out_if.sv
rtl/mcc/if/coo_mcc_lookup_if.sv
rtl/mcc/if/coo_mcc_result_if.sv
rtl/mcc/if/coo_mcc_done_if.sv
rtl/mcc/if/coo_mcc_ctl_if.sv
rtl/ram/coo_ram_1r1w.sv
rtl/compress/coo_bdi_pkg.sv
rtl/compress/coo_prefix_add.sv
rtl/compress/coo_comp_bdi.sv
rtl/compress/coo_compressor.sv
rtl/compress/coo_decomp_bdi.sv
rtl/compress/coo_decompressor.sv
