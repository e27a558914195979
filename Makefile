SHELL := /bin/bash
.DEFAULT_GOAL := help
.SUFFIXES:

BUILD := build
VENV ?= $(BUILD)/venv
ifneq ($(wildcard $(VENV)/bin/activate),)
export VIRTUAL_ENV := $(abspath $(VENV))
export PATH := $(VIRTUAL_ENV)/bin:$(PATH)
endif
PYTHON ?= python3
JOBS ?= $(shell nproc)
SIM ?= default
VERILATOR_CACHE ?= $(CURDIR)/build/verilator

include tools/tools.mk

# PRODUCT BUILD
# Two blocks share the repository: the slice (llc) and the compression controller (mcc). BLOCK picks
# one for lint, elab, synth and pnr. Without it, each of them takes both.
BLOCKS := llc mcc
BLOCK ?=
ifneq ($(filter-out $(BLOCKS),$(BLOCK)),)
$(error BLOCK=$(BLOCK) is not one of $(BLOCKS))
endif
BUILD_BLOCK := $(or $(BLOCK),llc)

llc_TOP := coo_llc
llc_TOP_FILE := rtl/top/coo_llc.sv
llc_PRODUCT_LIST := rtl/coo_llc.f
llc_CHECKER_LIST := rtl/coo_llc_chk.f
llc_LINT_WAIVERS := rtl/lint/coo_llc.vlt
llc_REGS_DOC := doc/interface.rst
llc_REGS_HEADER := include/coo_llc_regs.h
llc_REGS_OPTIONS :=
llc_UNITS :=

# The controller reuses the slice's package, RAM wrappers and codec, whose waivers stay with the slice.
mcc_TOP := coo_mcc
mcc_TOP_FILE := rtl/mcc/top/coo_mcc.sv
mcc_PRODUCT_LIST := rtl/coo_mcc.f
mcc_CHECKER_LIST := rtl/coo_mcc_chk.f
mcc_LINT_WAIVERS := rtl/lint/coo_llc.vlt $(filter-out %_unit.vlt,$(sort $(wildcard rtl/lint/coo_mcc*.vlt)))
mcc_REGS_DOC := doc/mcc/interface.rst
mcc_REGS_HEADER := include/coo_mcc_regs.h
mcc_REGS_OPTIONS := --prefix COO_MCC_ --index c=4 --rtl rtl/mcc/regs/coo_mcc_regs.sv
mcc_UNITS := coo_mcc_frontend coo_mcc_meta coo_mcc_datapath coo_mcc_axi_master coo_mcc_repack coo_mcc_alloc \
	coo_mcc_regs

TOP := $($(BUILD_BLOCK)_TOP)
TOP_FILE := $($(BUILD_BLOCK)_TOP_FILE)
PRODUCT_LIST := $($(BUILD_BLOCK)_PRODUCT_LIST)
CHECKER_LIST := $(wildcard $($(BUILD_BLOCK)_CHECKER_LIST))
MODEL_LIST := $(wildcard rtl/ram/models.f)
LINT_WAIVERS := $($(BUILD_BLOCK)_LINT_WAIVERS)
SLANG_OPTIONS := $(wildcard rtl/lint/slang.f)
REGS_CHECK = $(PYTHON) dv/scripts/check_regs_header.py --doc $($(BUILD_BLOCK)_REGS_DOC) \
	--header $($(BUILD_BLOCK)_REGS_HEADER) $($(BUILD_BLOCK)_REGS_OPTIONS)
UNITS := $($(BUILD_BLOCK)_UNITS)
INFRA := $(BUILD)/infra

# RAM MACROS
MACRO_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_LIBS = $(addprefix $(MACRO_LIB_DIR)/,fakeram_256x128.lib fakeregfile_128x64.lib fakeregfile_32x46.lib)
ELAB_BLACKBOXES ?=
# Elaboration warnings that are accepted, each as CODE:FILE with its reason in a comment above it.
# Any other warning fails make elab. None is accepted today.
ELAB_WAIVED :=

# SUITES
SUITE_ROOTS ?= dv
SUITE_FILES := $(sort $(shell find $(SUITE_ROOTS) -name suite.mk -not -path '*/build/*' 2>/dev/null))
SUITES := $(notdir $(patsubst %/suite.mk,%,$(SUITE_FILES)))
ifneq ($(words $(SUITES)),$(words $(sort $(SUITES))))
$(error two suite folders share a name: $(SUITES))
endif
# Suites named gl_ run on the netlist of make pnr and stay out of make test and make coverage.
CI_SUITES := $(filter-out gl_%,$(SUITES))
KNOWN_ISSUES := dv/known_issues.txt
# The longest suites start first, so that they do not finish alone at the end of a parallel run. The
# slice's top-level suites come next, then the controller's (dv/tests/mcc_*), then every unit suite.
LONG_SUITES := top_capacity top_stress top_compaction top_bounds top_review top_compress top_own_set
TOP_SUITES := $(filter $(notdir $(patsubst %/suite.mk,%,$(filter dv/tests/%,$(SUITE_FILES)))),$(CI_SUITES))
MCC_SUITES := $(filter mcc_%,$(CI_SUITES))
LLC_SUITES := $(filter-out $(MCC_SUITES),$(CI_SUITES))
ORDERED_SUITES := $(strip $(filter $(LONG_SUITES),$(CI_SUITES)) $(filter-out $(LONG_SUITES),$(filter top_%,$(CI_SUITES))) \
	$(filter-out $(LONG_SUITES) top_%,$(TOP_SUITES)) $(filter-out $(TOP_SUITES) top_%,$(CI_SUITES)))
CHECK_RESULTS := $(PYTHON) dv/scripts/check_results.py

# A list file names paths from the repository root, so runs in other folders get absolute paths.
absolute_list = sed -E -e 's|//.*||' -e '/^[[:space:]]*$$/d' \
	-e 's|^[[:space:]]*(\+incdir\+)?([^/+-])|\1$(CURDIR)/\2|' $(1)

.PHONY: help lint lint-units elab elab-units synth test coverage model formal mutants ci venv clean suite-run \
	search-own-set versions

help:
	@echo "Targets:"
	@echo "  make lint             Verilator -Wall and slang on the shipped build of every block, and the register header checks"
	@echo "  make elab             synthesis reads every block and refuses latches, loops, undriven and multiply driven nets and unlisted warnings"
	@echo "  make synth            synthesis of every block at the slow corner and 533 MHz, failing on negative setup slack"
	@echo "  BLOCK=llc|mcc         lint, elab, synthesize or lay out one block: the slice (llc) or the compression controller (mcc)"
	@echo "  make lint-units       with BLOCK=mcc, lint each controller unit found on its own, also before the top builds"
	@echo "  make elab-units       with BLOCK=mcc, the elaboration check of each controller unit found, on its own"
	@echo "  make pnr              layout of every unit of every block, routed-netlist equivalence and the netlist suites (not in ci)"
	@echo "  make pnr-unit-NAME    layout and equivalence of one unit ($(PNR_UNITS))"
	@echo "  make test             every suite of both blocks in parallel (JOBS=$(JOBS)), with a summary"
	@echo "  make test-NAME        one suite; SIM=verilator for the coverage build, SEED=N, TEST_FILTER=REGEX"
	@echo "  make search-own-set   top_own_set with SEARCH_TRIALS=$(SEARCH_TRIALS) stream shapes (not in ci)"
	@echo "  make coverage         every suite under Verilator, line, branch and cover-point coverage of each block (BLOCK=NAME for one)"
	@echo "  make mutants          run every row of dv/mutants/mutants.tsv against its suite"
	@echo "  make ci               lint, test, elab, coverage, formal and mutants, stopping at the first failure"
	@echo "  make model            protocol models (not part of ci)"
	@echo "  make formal           SymbiYosys proofs of the allocator, the set invariant, the compaction layout, and the controller's placement and free list"
	@echo "  make venv             Python environment in $(VENV)"
	@echo "  make versions         versions of the team tools"
	@echo "  make clean            remove $(BUILD)/ but the Python environment"
	@echo "Suites: $(or $(SUITES),none found)"

# UNITS OF A BLOCK
# A block whose top names units (UNITS) is checked whole only when every unit is defined in its product
# list. Until then lint and elab check the units that exist on their own, with the top's file left out,
# and fail naming the units that are missing. The unit waivers cover only the interface signals that the
# absent other side would drive or read.
UNIT_LIST := $(INFRA)/$(BUILD_BLOCK)_units.f
UNIT_LINT_WAIVERS := rtl/lint/$(TOP)_unit.vlt
list_sources = sed -E -e 's|//.*||' -e '/^[[:space:]]*$$/d' -e '/^[[:space:]]*[+-]/d' $(PRODUCT_LIST)
# Prints the units that no file of the product list defines.
missing_units = for unit in $(UNITS); do $(list_sources) | xargs grep -lqE "^[[:space:]]*module[[:space:]]+$$unit\b" \
	2> /dev/null || printf '%s ' $$unit; done

$(UNIT_LIST): $(PRODUCT_LIST)
	@mkdir -p $(INFRA)
	grep -vxF $(TOP_FILE) $(PRODUCT_LIST) > $@

# LINT
lint:
ifeq ($(BLOCK),)
	@rc=0; for block in $(BLOCKS); do $(MAKE) --no-print-directory lint BLOCK=$$block || rc=1; done; \
		if [ $$rc = 0 ]; then echo "lint: every block clean"; else echo "lint: failed"; fi; exit $$rc
else
	@test -f $(PRODUCT_LIST) || { echo "lint: $(PRODUCT_LIST) is missing"; exit 1; }
	@test -f $(TOP_FILE) || { echo "lint: $(TOP_FILE) is missing, so the shipped build cannot be checked"; exit 1; }
	@missing=$$($(missing_units)); if [ -n "$$missing" ]; then \
		$(MAKE) --no-print-directory lint-units BLOCK=$(BLOCK); $(REGS_CHECK); \
		echo "lint: $(TOP) cannot be checked whole, these units are missing: $$missing"; exit 1; fi
	verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(PRODUCT_LIST) \
		$(addprefix -f ,$(MODEL_LIST) $(CHECKER_LIST))
	slang --quiet --top $(TOP) -Wextra -Werror $(addprefix -f ,$(SLANG_OPTIONS)) -f $(PRODUCT_LIST) \
		$(addprefix -f ,$(MODEL_LIST) $(CHECKER_LIST))
	$(REGS_CHECK)
	@echo "lint: $(BLOCK) clean"
endif

lint-units: $(UNIT_LIST)
	@test -n "$(UNITS)" || { echo "lint-units: BLOCK=$(BUILD_BLOCK) names no units, run make lint"; exit 1; }
	@test -f $(UNIT_LINT_WAIVERS) || { echo "lint-units: $(UNIT_LINT_WAIVERS) is missing"; exit 1; }
	@missing=$$($(missing_units)); rc=0; found=0; for unit in $(UNITS); do \
		case " $$missing " in *" $$unit "*) continue;; esac; found=1; \
		echo "lint-units: $$unit"; \
		verilator --lint-only -Wall --top-module $$unit $(LINT_WAIVERS) $(UNIT_LINT_WAIVERS) -f $(UNIT_LIST) \
			$(addprefix -f ,$(MODEL_LIST) $(CHECKER_LIST)) || rc=1; \
		slang --quiet --top $$unit --allow-toplevel-iface-ports -Wextra -Werror $(addprefix -f ,$(SLANG_OPTIONS)) \
			-f $(UNIT_LIST) $(addprefix -f ,$(MODEL_LIST) $(CHECKER_LIST)) || rc=1; done; \
		test $$found = 1 || { echo "lint-units: no unit of $(TOP) is defined in $(PRODUCT_LIST)"; rc=1; }; \
		test -z "$$missing" || echo "lint-units: not checked, not yet in $(PRODUCT_LIST):" $$missing; \
		if [ $$rc = 0 ]; then echo "lint-units: clean"; else echo "lint-units: failed"; fi; exit $$rc

# ELABORATION
$(INFRA)/macros.v:
	@test -n "$(FLOW_HOME)" || { echo "elab: FLOW_HOME is not set, so the RAM macros cannot be read"; exit 1; }
	@for lib in $(MACRO_LIBS); do test -f $$lib || { echo "elab: missing $$lib"; exit 1; }; done
	@mkdir -p $(INFRA)
	yosys -q -p "read_liberty -lib $(MACRO_LIBS); write_verilog -blackboxes $@"

ELAB_LOG := $(INFRA)/elab$(if $(BLOCK),_$(BLOCK)).log

elab: $(INFRA)/macros.v
ifeq ($(BLOCK),)
	@rc=0; for block in $(BLOCKS); do $(MAKE) --no-print-directory elab BLOCK=$$block || rc=1; done; \
		if [ $$rc = 0 ]; then echo "elab: every block clean"; else echo "elab: failed"; fi; exit $$rc
else
	@test -f $(PRODUCT_LIST) || { echo "elab: $(PRODUCT_LIST) is missing"; exit 1; }
	@test -f $(TOP_FILE) || { echo "elab: $(TOP_FILE) is missing, so the design cannot be read"; exit 1; }
	@missing=$$($(missing_units)); if [ -n "$$missing" ]; then \
		$(MAKE) --no-print-directory elab-units BLOCK=$(BLOCK); \
		echo "elab: $(TOP) cannot be read whole, these units are missing: $$missing"; exit 1; fi
	$(call elab_check,$(TOP),$(PRODUCT_LIST),$(INFRA)/macros.v,$(ELAB_BLACKBOXES)) > $(ELAB_LOG) 2>&1 \
		|| { cat $(ELAB_LOG); echo "elab: refused, see $(ELAB_LOG)"; exit 1; }
	@awk -v waived="$(ELAB_WAIVED)" 'BEGIN { n = split(waived, list, " "); for (i = 1; i <= n; i++) ok[list[i]] = 1 } \
		/^[Ww]arning/ { code = $$2; gsub(/[][]/, "", code); file = $$3; sub(/:[0-9]*:?$$/, "", file); \
		if (!((code ":" file) in ok)) { print; bad = 1 } } END { exit bad }' $(ELAB_LOG) \
		|| { echo "elab: warnings above are not listed in ELAB_WAIVED, see $(ELAB_LOG)"; exit 1; }
	@echo "elab: $(BLOCK) clean"
endif

elab-units: $(INFRA)/macros.v $(UNIT_LIST)
	@test -n "$(UNITS)" || { echo "elab-units: BLOCK=$(BUILD_BLOCK) names no units, run make elab"; exit 1; }
	@missing=$$($(missing_units)); rc=0; found=0; for unit in $(UNITS); do \
		case " $$missing " in *" $$unit "*) continue;; esac; found=1; \
		log=$(INFRA)/elab_$$unit.log; \
		if $(call elab_check,$$unit,$(UNIT_LIST),$(INFRA)/macros.v,$(ELAB_BLACKBOXES)) > $$log 2>&1; then \
			echo "elab-units: $$unit clean"; else cat $$log; echo "elab-units: $$unit refused, see $$log"; rc=1; fi; \
		done; \
		test $$found = 1 || { echo "elab-units: no unit of $(TOP) is defined in $(PRODUCT_LIST)"; rc=1; }; \
		test -z "$$missing" || echo "elab-units: not checked, not yet in $(PRODUCT_LIST):" $$missing; exit $$rc

# SYNTHESIS
# Slow-corner RVT cells as the platform lists them, with its own cells not to use.
SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := syn/constraints.sdc
CELL_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_LIBS = $(addprefix $(CELL_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(addprefix $(MACRO_LIB_DIR)/,fakeram_256x128.lib fakeregfile_128x64.lib \
	fakeregfile_32x46.lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# Threads of make synth. On a shared machine, pass a smaller count (SYNTH_THREADS=4).
SYNTH_THREADS ?= $(shell nproc)

synth:
ifeq ($(BLOCK),)
	@rc=0; for block in $(BLOCKS); do $(MAKE) --no-print-directory synth BLOCK=$$block || rc=1; done; \
		if [ $$rc = 0 ]; then echo "synth: every block passed"; else echo "synth: failed"; fi; exit $$rc
else
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set, so the cell libraries cannot be read"; exit 1; }
	@for lib in $(CELL_LIBS) $(SYNTH_MACRO_LIBS); do test -f $$lib || { echo "synth: missing $$lib"; exit 1; }; done
	@mkdir -p $(SYNTH_DIR) && rm -f $(addprefix $(SYNTH_DIR)/$(TOP),.v .rpt .log)
	$(call synth_run,$(TOP),$(PRODUCT_LIST),$(SYNTH_SDC),$(SYNTH_DIR),$(CELL_LIBS) $(SYNTH_MACRO_LIBS),$(SYNTH_DONT_USE),$(SYNTH_THREADS),rst_n)
	@$(call synth_summary,$(TOP),$(SYNTH_DIR))
	$(PYTHON) syn/check_timing.py $(SYNTH_DIR)/$(TOP).rpt $(addprefix --macro ,$(basename $(notdir $(SYNTH_MACRO_LIBS))))
endif

# LAYOUT UNIT BY UNIT
# Every unit of a block is laid out on its own behind a flat-port wrapper in syn/units, from the one
# syn/config.mk and the same constraints as make synth (doc/synthesis.rst). BLOCK picks the units of
# make pnr, and make pnr-unit-NAME finds the block of its unit. Units listed in PNR_REDUCED_UNITS are
# laid out at 512 sets. The slice's netlist suites run on the whole slice at 512 sets.
llc_PNR_UNITS := coo_data_ctrl coo_tag_pipe coo_frontend coo_mshr coo_compactor coo_wb_buf \
	coo_compress_unit coo_decompressor coo_axi_master coo_regs
llc_PNR_UNIT_LIST := syn/units/units.f
llc_NETLIST_SUITES := $(filter-out gl_mcc_%,$(filter gl_%,$(SUITES)))
mcc_PNR_UNITS := coo_mcc_meta coo_mcc_frontend coo_mcc_repack coo_mcc_datapath coo_mcc_alloc \
	coo_compressor coo_decompressor coo_mcc_axi_master coo_mcc_regs
mcc_PNR_UNIT_LIST := syn/units/coo_mcc_units.f
mcc_NETLIST_SUITES := $(filter gl_mcc_%,$(SUITES))
# Without BLOCK, make pnr takes the units of both blocks in one pool, the longest first. A unit that
# both blocks hold is laid out once.
PNR_BLOCKS := $(or $(BLOCK),$(BLOCKS))
PNR_LONG_UNITS := coo_data_ctrl coo_frontend coo_mcc_meta coo_tag_pipe coo_compactor coo_mcc_frontend
PNR_BLOCK_UNITS := $(foreach block,$(PNR_BLOCKS),$($(block)_PNR_UNITS))
PNR_UNITS := $(filter $(PNR_BLOCK_UNITS),$(PNR_LONG_UNITS)) \
	$(filter-out $(PNR_LONG_UNITS),$(llc_PNR_UNITS) $(filter-out $(llc_PNR_UNITS),$(mcc_PNR_UNITS)))
PNR_UNITS := $(filter $(PNR_BLOCK_UNITS),$(PNR_UNITS))
PNR_REDUCED_UNITS := coo_tag_pipe
PNR_SET_W := 9
PNR_DEFINES := COO_SET_W=$(PNR_SET_W)
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= $(shell nproc)
PNR_UNIT_CORES ?= 2
PNR_EQ_SECONDS ?= 1800
# Prints the modules that the top of block $(1) instantiates, found by their u_ instance names.
top_units = grep -oE '^[[:space:]]*[a-z][a-z0-9_]*[[:space:]]+u_[a-z0-9_]+[[:space:]]*\(' $($(1)_TOP_FILE) \
	| awk '{ print $$1 }' | sort -u

# Whole-block netlists for the netlist suites: the slice at 512 sets, the controller at full size.
# Suites named gl_mcc_ run on the controller's netlist and every other gl_ suite on the slice's.
llc_PNR_SYNTH_DIR := $(PNR_DIR)/synth
llc_PNR_SYNTH_DEFINES := $(PNR_DEFINES)
llc_PNR_NETLIST := $(llc_PNR_SYNTH_DIR)/$(llc_TOP).v
mcc_PNR_SYNTH_DIR := $(PNR_DIR)/mcc_synth
mcc_PNR_SYNTH_DEFINES :=
mcc_PNR_NETLIST := $(mcc_PNR_SYNTH_DIR)/$(mcc_TOP).v
PNR_SYNTH_DIR := $($(BUILD_BLOCK)_PNR_SYNTH_DIR)
PNR_NETLIST := $($(BUILD_BLOCK)_PNR_NETLIST)
NETLIST_SUITES := $($(BUILD_BLOCK)_NETLIST_SUITES)

# $(1) unit: its folders, its block (the one of BLOCK where both have it), its sources and the
# reduced-size definition where it applies
pnr_unit_dir = $(PNR_DIR)/$(1)
pnr_flow = $(abspath $(PNR_DIR)/$(1)/flow)
pnr_results = $(call pnr_flow,$(1))/results/asap7/$(1)/base
pnr_reports = $(call pnr_flow,$(1))/reports/asap7/$(1)/base
pnr_block = $(firstword $(foreach block,$(BUILD_BLOCK) $(BLOCKS),$(if $(filter $(1),$($(block)_PNR_UNITS)),$(block))))
pnr_unit_list = $($(call pnr_block,$(1))_PNR_UNIT_LIST)
pnr_product_list = $($(call pnr_block,$(1))_PRODUCT_LIST)
pnr_defines = $(if $(filter $(1),$(PNR_REDUCED_UNITS)),$(PNR_DEFINES))

.PHONY: pnr pnr-netlist-suites pnr-synth pnr-units pnr-unit-% pnr-synth-% pnr-layout-% pnr-report-% pnr-eq-%

# The netlist suites run under the simulator from X with every test, whatever SIM and TEST_FILTER say.
pnr:
	@rc=0; \
		$(foreach block,$(PNR_BLOCKS),units="$$($(call top_units,$(block)))"; \
		test -n "$$units" || { echo "pnr: no unit instance found in $($(block)_TOP_FILE)"; rc=1; }; \
		for unit in $$units; do echo " $($(block)_PNR_UNITS) " | grep -qF " $$unit " \
		|| { echo "pnr: $$unit of $($(block)_TOP) is missing from $(block)_PNR_UNITS"; rc=1; }; done;) \
		$(MAKE) --no-print-directory -k -j$$(( $(PNR_CORES) / $(PNR_UNIT_CORES) > 0 ? $(PNR_CORES) / $(PNR_UNIT_CORES) : 1 )) \
		pnr-units || rc=1; \
		for block in $(PNR_BLOCKS); do \
		$(MAKE) --no-print-directory pnr-synth BLOCK=$$block || rc=1; \
		suites="$$($(MAKE) --no-print-directory -s pnr-netlist-suites BLOCK=$$block)"; \
		test -n "$$suites" || { echo "pnr: no netlist suite of $$block found"; rc=1; }; \
		for suite in $$suites; do env -u COCOTB_TEST_FILTER -u COCOTB_TESTCASE \
		$(MAKE) --no-print-directory test-$$suite SIM=default TEST_FILTER= || rc=1; done; done; \
		echo "== units"; for unit in $(PNR_UNITS); do \
		echo "$$unit: $$(cat $(PNR_DIR)/$$unit/result 2>/dev/null || echo 'no result')"; \
		grep -qx passed $(PNR_DIR)/$$unit/result 2>/dev/null || rc=1; done; \
		if [ $$rc = 0 ]; then echo "pnr: passed ($(PNR_BLOCKS))"; else echo "pnr: failed"; fi; exit $$rc

pnr-netlist-suites:
	@echo $(NETLIST_SUITES)

pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

# Each unit goes through synthesis, layout, the report check and the equivalence check. A failed step
# does not stop the later ones that do not need its output, and the unit's result file names the failures.
pnr-unit-%:
	@mkdir -p $(call pnr_unit_dir,$*) && rm -f $(call pnr_unit_dir,$*)/result
	@failed=; \
		$(MAKE) --no-print-directory pnr-synth-$* || failed="synthesis"; \
		if [ -z "$$failed" ]; then \
		$(MAKE) --no-print-directory pnr-layout-$* || failed="layout"; \
		$(MAKE) --no-print-directory pnr-report-$* > $(call pnr_unit_dir,$*)/report.txt 2>&1 || failed="$$failed report"; \
		cat $(call pnr_unit_dir,$*)/report.txt; \
		$(MAKE) --no-print-directory pnr-eq-$* || failed="$$failed equivalence"; fi; \
		if [ -z "$$failed" ]; then echo passed; else echo "failed:$$failed" | tr -s ' '; fi \
		> $(call pnr_unit_dir,$*)/result; \
		echo "pnr $*: $$(cat $(call pnr_unit_dir,$*)/result)"; test -z "$$failed"

pnr-synth-%:
	@rm -rf $(call pnr_unit_dir,$*)/synth
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set, so the cell libraries cannot be read"; exit 1; }
	@for lib in $(CELL_LIBS) $(SYNTH_MACRO_LIBS); do test -f $$lib || { echo "pnr: missing $$lib"; exit 1; }; done
	@test -n "$(call pnr_block,$*)" || { echo "pnr: $* is no unit of $(BLOCKS)"; exit 1; }
	@grep -q "/$*_flat.sv$$" $(call pnr_unit_list,$*) || { echo "pnr: $* has no wrapper in $(call pnr_unit_list,$*)"; exit 1; }
	@mkdir -p $(call pnr_unit_dir,$*)/synth
	$(call synth_run,$*_flat,$(call pnr_product_list,$*) $(call pnr_unit_list,$*),$(SYNTH_SDC),$(call pnr_unit_dir,$*)/synth,$(CELL_LIBS) $(SYNTH_MACRO_LIBS),$(SYNTH_DONT_USE),$(PNR_UNIT_CORES),rst_n,$(call pnr_defines,$*),$(abspath $(call pnr_unit_dir,$*)/synth/stages))
	@$(call synth_summary,$*_flat,$(call pnr_unit_dir,$*)/synth)

# The flow starts from the netlist of pnr-synth-UNIT, which stands in for its own synthesis step.
pnr-layout-%:
	@rm -rf $(call pnr_flow,$*)
	@test -f $(call pnr_unit_dir,$*)/synth/$*_flat.v || { echo "pnr: the netlist of $* is missing, run make pnr-synth-$*"; exit 1; }
	@mkdir -p $(call pnr_results,$*) $(call pnr_reports,$*)
	cp $(call pnr_unit_dir,$*)/synth/$*_flat.v $(call pnr_results,$*)/1_2_yosys.v
	cp $(SYNTH_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	nice $(call layout_run,$(abspath syn/config.mk),$(call pnr_flow,$*),$(PNR_UNIT_CORES),\
		PNR_UNIT=$* PNR_PRODUCT_LIST=$(call pnr_product_list,$*) -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc finish) \
		> $(call pnr_unit_dir,$*)/flow.log 2>&1 \
		|| { tail -n 30 $(call pnr_unit_dir,$*)/flow.log; echo "pnr: the layout flow of $* failed, see $(call pnr_unit_dir,$*)/flow.log"; exit 1; }

pnr-report-%:
	$(PYTHON) syn/layout_report.py --reports $(call pnr_reports,$*) --results $(call pnr_results,$*) --corners WC BC

pnr-eq-%:
	@test -f $(call pnr_results,$*)/6_final.v || { echo "pnr: the routed netlist of $* is missing"; exit 1; }
	@test -d $(call pnr_unit_dir,$*)/synth/stages || { echo "pnr: the synthesis stages of $* are missing, run make pnr-synth-$*"; exit 1; }
	@rm -rf $(call pnr_unit_dir,$*)/eq && mkdir -p $(call pnr_unit_dir,$*)/eq/in
	cp $(call pnr_results,$*)/6_final.v $(call pnr_unit_dir,$*)/eq/in/routed.v
	cp -r $(call pnr_unit_dir,$*)/synth/stages $(call pnr_unit_dir,$*)/eq/in/stages
	$(call eq_reference,$*_flat,$(call pnr_product_list,$*) $(call pnr_unit_list,$*),$(call pnr_defines,$*),$(CELL_LIBS) $(SYNTH_MACRO_LIBS),$(call pnr_unit_dir,$*)/eq/in/reference.v) \
		> $(call pnr_unit_dir,$*)/eq/reference.log 2>&1 || { tail -n 20 $(call pnr_unit_dir,$*)/eq/reference.log; echo "pnr: no reference for $*"; exit 1; }
	@$(call eq_job,$(call pnr_unit_dir,$*)/eq/job.yaml,$*_flat,in/reference.v,in/routed.v,$(CELL_LIBS) $(SYNTH_MACRO_LIBS),in/stages,clk,$(PNR_EQ_SECONDS),$(PNR_UNIT_CORES),rst_n)
	@( $(call eq_run,$$(realpath $(call pnr_unit_dir,$*)/eq),job.yaml) ) > $(call pnr_unit_dir,$*)/eq/check.log 2>&1; rc=$$?; \
		tail -n 5 $(call pnr_unit_dir,$*)/eq/check.log; \
		if [ $$rc = 0 ]; then echo "equivalence: the routed netlist of $* equals the RTL"; \
		else echo "equivalence: $* failed with exit $$rc (only 0 is a proof), see $(call pnr_unit_dir,$*)/eq/check.log"; exit 1; fi

# The netlist suites of a block run on the whole block, synthesized as make synth does it, with the
# slice at 512 sets.
pnr-synth:
	@rm -rf $(PNR_SYNTH_DIR)
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set, so the cell libraries cannot be read"; exit 1; }
	@for lib in $(CELL_LIBS) $(SYNTH_MACRO_LIBS); do test -f $$lib || { echo "pnr: missing $$lib"; exit 1; }; done
	@mkdir -p $(PNR_SYNTH_DIR)
	$(call synth_run,$(TOP),$(PRODUCT_LIST),$(SYNTH_SDC),$(PNR_SYNTH_DIR),$(CELL_LIBS) $(SYNTH_MACRO_LIBS),$(SYNTH_DONT_USE),$(PNR_CORES),rst_n,$($(BUILD_BLOCK)_PNR_SYNTH_DEFINES))
	@$(call synth_summary,$(TOP),$(PNR_SYNTH_DIR))

# TESTS
test:
	@test -n "$(CI_SUITES)" || { echo "test: no suite.mk found under $(SUITE_ROOTS)"; exit 1; }
	@rm -rf $(addsuffix $(if $(filter verilator,$(SIM)),/verilator),$(addprefix $(BUILD)/test/,$(CI_SUITES)))
	@rc=0; start=$$(date +%s); $(MAKE) -k -j$(JOBS) -Otarget --no-print-directory $(addprefix test-,$(ORDERED_SUITES)) \
		|| rc=1; echo "== summary after $$(( $$(date +%s) - start )) s"; \
		$(CHECK_RESULTS) --dir $(BUILD)/test $(if $(filter verilator,$(SIM)),--subdir verilator) \
		--summary $(ORDERED_SUITES) || rc=1; exit $$rc

test-%:
	@$(MAKE) --no-print-directory suite-run SUITE=$*

# A longer search of the own-set wait than the suite runs in CI, not part of make test or make ci
SEARCH_TRIALS ?= 500
search-own-set:
	@$(MAKE) --no-print-directory suite-run SUITE=top_own_set OWN_SET_TRIALS=$(SEARCH_TRIALS) SUITE_TIMEOUT=3600

ifdef SUITE
SUITE_DIR := $(patsubst %/suite.mk,%,$(filter %/$(SUITE)/suite.mk,$(SUITE_FILES)))
ifeq ($(SUITE_DIR),)
$(error no suite named $(SUITE) under $(SUITE_ROOTS); suites: $(SUITES))
endif
SUITE_FILELISTS :=
SUITE_DEFINES :=
SUITE_SOURCES :=
SUITE_PYTHONPATH :=
SUITE_SEED := 1
SUITE_TIMEOUT := 900
SUITE_RANDOM_INIT :=
SUITE_CELL_MODELS :=
include $(SUITE_DIR)/suite.mk
SUITE_SEED := $(or $(SEED),$(SUITE_SEED))
RUN_DIR := $(BUILD)/test/$(SUITE)$(if $(filter verilator,$(SIM)),/verilator)
ABS_RUN_DIR := $(abspath $(RUN_DIR))
empty :=
space := $(empty) $(empty)
comma := ,

COCOTB_ENV = COCOTB_TOPLEVEL=$(SUITE_TOPLEVEL) \
	COCOTB_TEST_MODULES=$(subst $(space),,$(SUITE_TEST_MODULES)) \
	COCOTB_RANDOM_SEED=$(SUITE_SEED) \
	COCOTB_RESULTS_FILE=$(ABS_RUN_DIR)/results.xml \
	$(if $(TEST_FILTER),COCOTB_TEST_FILTER='$(TEST_FILTER)') \
	PYTHONPATH=$(subst $(space),:,$(abspath $(SUITE_PYTHONPATH))) \
	PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
	GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)"

# Verilator runs the same testbench for line, branch and cover-point coverage. Suites of one top and
# source set share one model, which is built once and kept under VERILATOR_CACHE until a source changes.
VERILATOR_OPTIONS = --assert --timing --coverage-line --coverage-user \
	-Wno-fatal $(if $(filter 1,$(SUITE_RANDOM_INIT)),--x-assign unique --x-initial unique)
VERILATOR_PLUSARGS = +verilator+seed+$(SUITE_SEED) $(if $(filter 1,$(SUITE_RANDOM_INIT)),+verilator+rand+reset+2)
VERILATOR_MAKE = $(MAKE) --no-print-directory -f $$(cocotb-config --makefiles)/Makefile.sim \
	SIM=verilator TOPLEVEL_LANG=verilog COCOTB_TOPLEVEL=$(SUITE_TOPLEVEL) \
	COCOTB_TEST_MODULES=$(subst $(space),,$(SUITE_TEST_MODULES)) COCOTB_RANDOM_SEED=$(SUITE_SEED) \
	COCOTB_RESULTS_FILE=$(ABS_RUN_DIR)/results.xml
VERILATOR_MODEL = $(CURDIR)/dv/scripts/verilator_model.sh $(VERILATOR_CACHE) $(SUITE_TOPLEVEL) sources.f \
	"$(VERILATOR_OPTIONS)" build.log -- $(VERILATOR_MAKE)

suite-run:
	@test -n "$(SUITE_TOPLEVEL)" -a -n "$(SUITE_TEST_MODULES)" \
		|| { echo "$(SUITE): SUITE_TOPLEVEL and SUITE_TEST_MODULES must be set in $(SUITE_DIR)/suite.mk"; exit 1; }
	@command -v cocotb-config > /dev/null || { echo "$(SUITE): cocotb not found, run make venv"; exit 1; }
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@for define in $(SUITE_DEFINES); do echo "+define+$$define"; done > $(RUN_DIR)/sources.f
	@for list in $(SUITE_FILELISTS); do test -f $$list || { echo "$(SUITE): missing $$list" >&2; exit 1; }; \
		$(call absolute_list,$$list); done >> $(RUN_DIR)/sources.f
	@for source in $(SUITE_SOURCES); do test -f $$source || { echo "$(SUITE): missing $$source$(if $(filter gl_%,$(SUITE)), (run make pnr-synth$(if $(filter gl_mcc_%,$(SUITE)), BLOCK=mcc) first))" >&2; exit 1; }; \
		echo $(CURDIR)/$$source; done >> $(RUN_DIR)/sources.f
	@for model in $(SUITE_CELL_MODELS); do test -f $$model || { echo "$(SUITE): missing $$model" >&2; exit 1; }; \
		echo $$model; done >> $(RUN_DIR)/sources.f
	$(if $(strip $(SUITE_CELL_MODELS)),@echo "$(SIM_NETLIST_OPTIONS)" >> $(RUN_DIR)/sources.f)
	@echo "$(SUITE): seed $(SUITE_SEED), logs in $(RUN_DIR)"
ifeq ($(SIM),verilator)
	@cd $(RUN_DIR) && { start=$$(date +%s); model=$$($(VERILATOR_MODEL)); echo $$? > build.status; \
		built=$$(date +%s); if [ "$$(cat build.status)" = 0 ] && [ -z "$(MODEL_ONLY)" ]; then \
		SIM_ARGS="$(VERILATOR_PLUSARGS)" $(COCOTB_ENV) timeout -k 30 $(SUITE_TIMEOUT) $(VERILATOR_MAKE) SIM_BUILD=$$model \
		> sim.log 2>&1; echo $$? > sim.status; fi; \
		echo "$$((built - start)) $$(($$(date +%s) - built))" > seconds.txt; }
	@$(if $(MODEL_ONLY),test "$$(cat $(RUN_DIR)/build.status)" = 0 || { cat $(RUN_DIR)/build.log; exit 1; }, \
		$(CHECK_RESULTS) --dir $(RUN_DIR) --suite $(SUITE) --known $(KNOWN_ISSUES) --timeout $(SUITE_TIMEOUT))
else
	@cd $(RUN_DIR) && { start=$$(date +%s); \
		$(call sim_compile,$(SUITE_TOPLEVEL),sources.f) > build.log 2>&1; echo $$? > build.status; \
		built=$$(date +%s); if [ "$$(cat build.status)" = 0 ]; then \
		$(COCOTB_ENV) timeout -k 30 $(SUITE_TIMEOUT) \
		$(call sim_run,$(SUITE_TOPLEVEL),sources.f,$(SUITE_SEED),$(SUITE_RANDOM_INIT)) > sim.log 2>&1; \
		echo $$? > sim.status; fi; echo "$$((built - start)) $$(($$(date +%s) - built))" > seconds.txt; }
	@$(CHECK_RESULTS) --dir $(RUN_DIR) --suite $(SUITE) --known $(KNOWN_ISSUES) --timeout $(SUITE_TIMEOUT) \
		--sim-status-counts
endif
endif

# COVERAGE
# Each block has its own suites, top-level model, measured folder, exclusions and cover-point plan, and
# is judged alone, so the slice's figures do not take in the controller's runs of the shared codec and
# RAM wrappers. BLOCK=llc or BLOCK=mcc measures one block. Both top-level models are built first with
# every job, and the suites then share them.
COVERAGE_DIR := $(BUILD)/cov
COVERAGE_BLOCKS := $(or $(BLOCK),$(BLOCKS))
llc_COVERAGE_SUITES := $(filter $(LLC_SUITES),$(ORDERED_SUITES))
llc_COVERAGE_MODEL_SUITE := $(firstword $(filter top_%,$(LLC_SUITES)))
llc_COVERAGE_OPTIONS := --scope rtl/ --outside rtl/mcc/ --exclusions dv/coverage/exclusions.txt \
	--plan doc/verification.rst --cover-prefix top --out $(COVERAGE_DIR)
mcc_COVERAGE_SUITES := $(filter $(MCC_SUITES),$(ORDERED_SUITES))
mcc_COVERAGE_MODEL_SUITE := $(firstword $(filter $(MCC_SUITES),$(TOP_SUITES)))
mcc_COVERAGE_OPTIONS := --scope rtl/mcc/ --exclusions dv/coverage/mcc_exclusions.txt \
	--plan doc/mcc/verification.rst --cover-prefix mcc --out $(COVERAGE_DIR)/mcc
# The longest top-level suites of both blocks start first and the unit suites next, because each unit
# suite builds its own model. The short top-level suites fill the end of the run.
MCC_LONG_SUITES := mcc_meta mcc_random mcc_perf
COVERAGE_ALL := $(foreach block,$(COVERAGE_BLOCKS),$($(block)_COVERAGE_SUITES))
COVERAGE_FIRST := $(filter $(LONG_SUITES) $(MCC_LONG_SUITES),$(COVERAGE_ALL)) \
	$(filter-out $(TOP_SUITES),$(COVERAGE_ALL))
COVERAGE_SUITES := $(COVERAGE_FIRST) $(filter-out $(COVERAGE_FIRST),$(COVERAGE_ALL))
COVERAGE_MODEL_SUITES := $(strip $(foreach block,$(COVERAGE_BLOCKS),$($(block)_COVERAGE_MODEL_SUITE)))

coverage:
	@test -n "$(CI_SUITES)" || { echo "coverage: no suite.mk found under $(SUITE_ROOTS)"; exit 1; }
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@rm -rf $(COVERAGE_DIR)
	@start=$$(date +%s); \
		$(if $(COVERAGE_MODEL_SUITES),$(MAKE) -j$(JOBS) --no-print-directory BUILD=$(COVERAGE_DIR) VENV=$(VENV) \
		SIM=verilator MODEL_ONLY=1 $(addprefix test-,$(COVERAGE_MODEL_SUITES)) || exit 1; \
		echo "coverage: top-level models ready after $$(( $$(date +%s) - start )) s";) \
		$(MAKE) -k -j$(JOBS) -Otarget --no-print-directory BUILD=$(COVERAGE_DIR) VENV=$(VENV) SIM=verilator \
		$(addprefix test-,$(COVERAGE_SUITES)); \
		echo "coverage: suites ran in $$(( $$(date +%s) - start )) s"
	@$(CHECK_RESULTS) --dir $(COVERAGE_DIR)/test --subdir verilator --summary $(COVERAGE_SUITES) || true
	@rc=0; $(foreach block,$(COVERAGE_BLOCKS),echo "== coverage of $($(block)_TOP)"; \
		$(PYTHON) dv/scripts/coverage.py --runs $(COVERAGE_DIR)/test $($(block)_COVERAGE_OPTIONS) \
		--suites $($(block)_COVERAGE_SUITES) || rc=1;) exit $$rc

# MUTANTS
mutants:
	JOBS=$(JOBS) VENV=$(VENV) dv/scripts/run_mutants.sh

# PROTOCOL MODELS
model:
	@test -x model/run.sh || { echo "model: model/run.sh is missing or not executable"; exit 1; }
	model/run.sh

# FORMAL PROOFS
formal:
	formal/run.sh $(BUILD)/formal

# CONTINUOUS INTEGRATION
# Each step prints its wall-clock time, which doc/verification.rst records.
CI_STEPS := lint test elab coverage formal mutants

ci:
	@for step in $(CI_STEPS); do start=$$(date +%s); \
		$(MAKE) --no-print-directory $$step || { echo "ci: $$step failed after $$(( $$(date +%s) - start )) s"; exit 1; }; \
		echo "ci: $$step passed in $$(( $$(date +%s) - start )) s"; done

venv:
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/scripts/requirements.txt

versions:
	@$(tool_versions)

clean:
	find $(BUILD) -mindepth 1 -maxdepth 1 ! -name venv -exec rm -rf {} +
