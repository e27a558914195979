REPO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export DESIGN_NAME = coo_llc
export DESIGN_NICKNAME = coo_llc
export PLATFORM = asap7

# SOURCES
# Layout starts from the netlist of make synth, so the RTL list is given for reference runs only.
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell sed -e 's|//.*||' -e '/^[[:space:]]*$$/d' $(REPO_ROOT)/rtl/coo_llc.f))
export SYNTH_NETLIST_FILES = $(REPO_ROOT)/build/pnr/synth/coo_llc.v
export SDC_FILE = $(REPO_ROOT)/syn/constraints.sdc

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RESET TIMING
export POST_SYNTH_TCL = $(REPO_ROOT)/syn/reset_untimed.tcl
export PRE_RESIZE_TCL = $(REPO_ROOT)/syn/reset_timed.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/syn/final_checks.tcl

# FLOORPLAN
# At 512 sets the 296 macros take about 82% of the cell area, so the core is sized for them.
# At 40% the macro channels ran short of tracks, and detailed routing did not close.
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.60
