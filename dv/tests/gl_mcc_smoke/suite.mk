# The controller's netlist of make pnr-synth BLOCK=mcc, at full size, with the kit's cell models.
SUITE_TOPLEVEL := coo_mcc
SUITE_FILELISTS := rtl/ram/models.f
SUITE_SOURCES := $(mcc_PNR_NETLIST)
SUITE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
SUITE_TEST_MODULES := test_gl_mcc_smoke
SUITE_PYTHONPATH := dv/model dv/tests/common dv/tests/gl_mcc_smoke
SUITE_SEED := 11
SUITE_TIMEOUT := 5400
