rtl/compress/coo_bdi_pkg.sv
rtl/compress/coo_prefix_add.sv
rtl/compress/coo_comp_bdi.sv
rtl/compress/coo_compressor.sv
rtl/compress/coo_compress_unit.sv
rtl/compress/coo_decomp_bdi.sv
rtl/compress/coo_decompressor.sv
