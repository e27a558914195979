# The synthesized netlist of make pnr, at its reduced set count, with the kit's cell models.
SUITE_TOPLEVEL := coo_llc
SUITE_FILELISTS := rtl/ram/models.f
SUITE_SOURCES := $(llc_PNR_NETLIST)
SUITE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
SUITE_TEST_MODULES := test_gl_smoke
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/top_compaction dv/tests/gl_smoke
SUITE_SEED := 7
SUITE_TIMEOUT := 5400
export COO_SET_W := $(PNR_SET_W)
