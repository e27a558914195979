SUITE_TOPLEVEL := tb_compress_unit
SUITE_TEST_MODULES := test_compressor
SUITE_FILELISTS := dv/unit/compressor/compressor.f rtl/compress/compress.f
SUITE_SOURCES := rtl/chk/coo_compressor_chk.sv dv/unit/compressor/tb_compress_unit.sv
SUITE_PYTHONPATH := dv/model dv/unit/compressor
SUITE_SEED := 1
