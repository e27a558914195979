REPO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# UNIT
# make pnr names the unit, whose flat-port wrapper in syn/units is the layout top.
ifeq ($(PNR_UNIT),)
$(error PNR_UNIT is not set, so the config names no unit)
endif
export DESIGN_NAME = $(PNR_UNIT)_flat
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM = asap7

# SOURCES
# Layout starts from the netlist of make pnr, so the RTL list is given for reference runs only.
PNR_PRODUCT_LIST ?= rtl/coo_llc.f
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell sed -e 's|//.*||' -e '/^[[:space:]]*$$/d' \
	$(REPO_ROOT)/$(PNR_PRODUCT_LIST)) syn/units/$(PNR_UNIT)_flat.sv)
export SYNTH_NETLIST_FILES = $(REPO_ROOT)/build/pnr/$(PNR_UNIT)/synth/$(PNR_UNIT)_flat.v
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
# The false path is set before 1_synth.sdc is written and taken back before the clock tree, whose
# step writes 4_cts.sdc for every later step. No step between them writes an SDC (3_place.sdc is a
# copy of 2_floorplan.sdc), so a hook there would lose the change.
export POST_SYNTH_TCL = $(REPO_ROOT)/syn/reset_untimed.tcl
export PRE_CTS_TCL = $(REPO_ROOT)/syn/reset_timed.tcl

# HOLD
# Hold is repaired to a margin of 20 ps, because the extracted layout at BC loses slack against the
# estimate on register-driven outputs (11.5 ps in the front end's first run). Its second run lost about
# 40 ps on outputs without a hold buffer, so the margin does not cover every unit.
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(REPO_ROOT)/syn/hold_repair.tcl

# The controller's units, the MSHR file and the compaction engine are repaired to 40 ps of hold slack.
# The controller's front end met hold after global routing but missed it at BC by 24.7 ps on a
# register-driven output after detailed routing. With 20 ps the MSHR file missed it by 1.8 ps, and the
# compaction engine by 3.2 ps on outputs of its operation that lost about 24 ps after global routing.
ifneq ($(filter coo_mcc_% coo_compressor coo_mshr coo_compactor,$(PNR_UNIT)),)
export HOLD_SLACK_MARGIN = 40
endif

# The register-driven outputs of the front end and the tag pipeline lose 30 ps to 45 ps of hold
# slack at BC between global routing and the extracted layout, which no smaller margin covered.
# With 20 ps the tag pipeline missed hold at BC by 8.2 ps on engine_handoff_op, and with 50 ps by
# 0.5 ps on mshr_alloc_data, so it is repaired to 60 ps.
ifeq ($(PNR_UNIT),coo_frontend)
export HOLD_SLACK_MARGIN = 50
endif
ifeq ($(PNR_UNIT),coo_tag_pipe)
export HOLD_SLACK_MARGIN = 60
endif
# With 40 ps the controller's metadata pipeline missed hold at BC by 1.4 ps on dp_cmd_cmd[589], a
# register-driven output without a hold buffer that lost more than 41 ps after global routing.
ifeq ($(PNR_UNIT),coo_mcc_meta)
export HOLD_SLACK_MARGIN = 60
endif

# REPORTS
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/syn/final_checks.tcl

# FLOORPLAN
# Small units have more port bits than their cells have edge, so their core is set by the
# pins (about 0.1 um of edge per pin on M4 and M5) and not by the cell area.
export PLACE_DENSITY ?= 0.60

ifeq ($(PNR_UNIT),coo_regs)
export DIE_AREA = 0 0 50 50
export CORE_AREA = 2 2 48 48
else ifeq ($(PNR_UNIT),coo_axi_master)
export DIE_AREA = 0 0 50 50
export CORE_AREA = 2 2 48 48
else ifeq ($(PNR_UNIT),coo_data_ctrl)
export DIE_AREA = 0 0 848 752
export CORE_AREA = 2 2 846 750
export MACRO_PLACEMENT_TCL = $(REPO_ROOT)/syn/place/coo_data_ctrl.tcl
# Setup is repaired to a margin of 100 ps, which the hold repairs keep too. The tree reaches the
# registers about 280 ps after the port clock at WC, so hold pads every input, and the pads behind the
# write data rotation sit on the path of its select. The extracted layout took 78 ps from that path
# against global routing and missed setup by 7.5 ps.
export SETUP_SLACK_MARGIN = 100
else ifeq ($(PNR_UNIT),coo_tag_pipe)
# The macros stand in full-height columns 55 um wide at both sides of the core, so the ports
# take only the top and bottom edges between them. Their 7,198 port bits need M7 as well as M5
# there, and the core is wider than its cells need to give them 480 um of edge.
export DIE_AREA = 0 0 360 260
export CORE_AREA = 2 2 358 258
export MACRO_PLACEMENT_TCL = $(REPO_ROOT)/syn/place/coo_tag_pipe.tcl
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude top:0-60 -exclude top:300-360 \
	-exclude bottom:0-60 -exclude bottom:300-360
export PLACE_DENSITY = 0.45
# The macro's M4 supply stripes end beside its pins, so vias are kept off its pin edges.
export PRE_GLOBAL_ROUTE_TCL = $(REPO_ROOT)/syn/place/macro_pin_edges.tcl
else ifeq ($(PNR_UNIT),coo_frontend)
export CORE_UTILIZATION = 35
else ifeq ($(PNR_UNIT),coo_mcc_meta)
# The macros stand in a band at the bottom of the core, 113 um high, so no port is placed on
# that edge or beside the band.
export DIE_AREA = 0 0 250 250
export CORE_AREA = 2 2 248 248
export MACRO_PLACEMENT_TCL = $(REPO_ROOT)/syn/place/columns.tcl
export PNR_MACRO_ROWS = 3
export PNR_MACRO_COUNT = 34
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-120 -exclude right:0-120
# The macro's M4 supply stripes end beside its pins, so vias are kept off its pin edges.
export PRE_GLOBAL_ROUTE_TCL = $(REPO_ROOT)/syn/place/macro_pin_edges.tcl
else ifeq ($(PNR_UNIT),coo_mcc_frontend)
# The macros stand in a band of 100 um x 46 um at the bottom left of the core, with no port
# beside it.
export DIE_AREA = 0 0 290 290
export CORE_AREA = 2 2 288 288
export MACRO_PLACEMENT_TCL = $(REPO_ROOT)/syn/place/columns.tcl
export PNR_MACRO_ROWS = 2
export PNR_MACRO_COUNT = 12
export PLACE_PINS_ARGS = -exclude bottom:0-115 -exclude left:0-55
else ifeq ($(PNR_UNIT),coo_mcc_repack)
# The page buffer stands in a band of 113 um x 96 um at the bottom left of the core, with no
# port beside it. The core is set by the pins that are left.
export DIE_AREA = 0 0 160 160
export CORE_AREA = 2 2 158 158
export MACRO_PLACEMENT_TCL = $(REPO_ROOT)/syn/place/columns.tcl
export PNR_MACRO_ROWS = 1
export PNR_MACRO_COUNT = 4
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-105
else ifeq ($(PNR_UNIT),coo_mcc_axi_master)
# Three client ports and the AXI port come to 2,682 port bits.
export DIE_AREA = 0 0 76 76
export CORE_AREA = 2 2 74 74
else
export CORE_UTILIZATION ?= 40
endif
