# Team tool commands, included by the top-level Makefile.

# SIMULATION (Poppy with cocotb over VPI)
SIM_TIMESCALE := 1ns/1ps
SIM_VPI_LIB = $(shell cocotb-config --lib-name-path vpi icarus)

# $(1) top, $(2) source list, $(3) seed, $(4) 1 for a random two-state start
sim_sources = --timescale $(SIM_TIMESCALE) --top $(1) -f $(2)
sim_compile = poppy sim --lint-only $(call sim_sources,$(1),$(2))
sim_run = poppy sim -vpi $(SIM_VPI_LIB) --seed $(3) $(call sim_sources,$(1),$(2)) \
	$(if $(filter 1,$(4)),--two-state=random:$(3) --two-state-module $(1))

# ELABORATION CHECK (synthesis front end in lint mode)
# $(1) top, $(2) source list, $(3) trusted macro models, $(4) further black boxes
elab_check = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --ours ,$(3)) --empty-blackboxes \
	$(addprefix --blackbox ,$(4)) -f $(2)

# SYNTHESIS
# $(1) top, $(2) source lists, $(3) constraints, $(4) output folder, $(5) Liberty files with the macros last,
# $(6) cells not to use, $(7) threads, $(8) reset input, and optionally $(9) macro definitions (NAME=VALUE) and
# $(10) a folder for the inner stages that guide the equivalence checker.
# The netlist, report and log are written as $(4)/$(1).v, .rpt and .log.
synth_run = SYNTH_TOP=$(1) SYNTH_LISTS="$(2)" SYNTH_SDC=$(3) SYNTH_OUT=$(4) SYNTH_LIBS="$(5)" \
	SYNTH_DONT_USE="$(6)" SYNTH_THREADS=$(7) SYNTH_PATHS=20 SYNTH_RESET=$(8) \
	SYNTH_DEFINES="$(9)" SYNTH_STAGES=$(10) \
	gatesyn tools/synth.tcl > $(4)/$(1).log 2>&1 \
	|| { tail -n 20 $(4)/$(1).log; echo "synthesis: failed, see $(4)/$(1).log"; exit 1; }
# $(1) top, $(2) output folder: the result notes, which time the netlist against the layout estimate
synth_summary = grep -E '^Note: \[FLOW-04[0-6]\]' $(2)/$(1).log \
	|| { echo "synthesis: no result note in $(2)/$(1).log"; exit 1; }

# NETLIST SIMULATION
# Cell models run without their specify blocks, so the netlist starts from X and runs at zero delay.
# The flat netlist is large, so it takes two threads.
SIM_NETLIST_OPTIONS := -nospecify --threads 2

# LAYOUT (laypnr under OpenROAD-flow-scripts, which takes OpenROAD's command line)
# $(1) flow config, $(2) work folder, $(3) cores, $(4) goals and further make arguments. The final checks
# read the router's own checks from LAYOUT_CHECKS_TCL.
# The flow's Makefile writes some files of a step as side effects of another step's rule, so it runs
# one job at a time and without the calling make's options: make pnr passes -j and -k, under which it
# looked for those files before their step had run.
layout_run = env -u MAKEFLAGS -u MFLAGS LAYOUT_CHECKS_TCL=$(abspath tools/layout_checks.tcl) $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) WORK_HOME=$(2) \
	FLOW_VARIANT=base OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(3) $(4)

# EQUIVALENCE (gatesyn writes the word-level reference, eqcheck proves a netlist against it)
EQ_REPORT := eq_report.json
# $(1) top, $(2) source lists, $(3) macro definitions, $(4) Liberty files, $(5) reference file
eq_reference = gatesyn ref --top $(1) $(addprefix --lib ,$(4)) $(addprefix -D ,$(3)) --ignore-assertions \
	-o $(5) $(addprefix -f ,$(2))
# $(1) job file, $(2) top, $(3) reference, $(4) netlist, $(5) Liberty files, $(6) stages folder, $(7) clock,
# $(8) time limit in seconds, $(9) threads, $(10) active-low reset input. Paths are relative to the folder where
# the check runs. Both designs are compared from the end of one reset cycle, because registers without a reset
# (data and payload registers) may otherwise power up in states that the other design lacks.
eq_job = { echo "input_paths:"; \
	echo "  - ['$(3)', '$(3).boxes']"; \
	echo "  - ['$(4)', '$(3).boxes']"; \
	echo "verilog_design1_top: '$(2)'"; \
	echo "verilog_design2_top: '$(2)'"; \
	echo "liberty_files:"; $(foreach lib,$(5),echo "  - '$(lib)'";) \
	echo "mode: replace"; \
	echo "golden_x: free"; \
	echo "coarse_cells: true"; \
	echo "clock: ['$(7)']"; \
	echo "reset: {$(10): 0}"; \
	echo "reset_cycles: 1"; \
	echo "hints: ['$(6)']"; \
	echo "budget_wall_s: $(8)"; \
	echo "threads: $(9)"; \
	echo "report_json: $(EQ_REPORT)"; \
	echo "log_file: eq.log"; } > $(1)
# $(1) folder, $(2) job file in it. Only exit 0 is a proof; 2 is no answer. The JSON report must say
# so too, with every comparable output compared, or the run fails.
eq_run = cd $(1) && eqcheck --config $(2) && $(PYTHON) $(CURDIR)/tools/eq_verdict.py $(EQ_REPORT)

# VERSIONS
tool_versions = poppy --version; gatesyn --version; laypnr -version; eqcheck --version
