SUITE_TOPLEVEL := tb_decompressor
SUITE_TEST_MODULES := test_decompressor
SUITE_FILELISTS := dv/unit/decompressor/decompressor.f rtl/compress/compress.f
SUITE_SOURCES := rtl/chk/coo_compressor_chk.sv rtl/chk/coo_decompressor_chk.sv \
	dv/unit/decompressor/tb_decompressor.sv
SUITE_PYTHONPATH := dv/model dv/unit/compressor dv/unit/decompressor
SUITE_SEED := 1
