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
# $(6) cells not to use, $(7) threads, $(8) reset input. The netlist, report and log are written as $(4)/$(1).v, .rpt and .log.
synth_run = SYNTH_TOP=$(1) SYNTH_LISTS="$(2)" SYNTH_SDC=$(3) SYNTH_OUT=$(4) SYNTH_LIBS="$(5)" \
	SYNTH_DONT_USE="$(6)" SYNTH_THREADS=$(7) SYNTH_PATHS=20 SYNTH_RESET=$(8) \
	gatesyn tools/synth.tcl > $(4)/$(1).log 2>&1 \
	|| { tail -n 20 $(4)/$(1).log; echo "synthesis: failed, see $(4)/$(1).log"; exit 1; }
# $(1) top, $(2) output folder: the result notes, which time the netlist against the layout estimate
synth_summary = grep -E '^Note: \[FLOW-04[0-6]\]' $(2)/$(1).log \
	|| { echo "synthesis: no result note in $(2)/$(1).log"; exit 1; }

# VERSIONS
tool_versions = poppy --version; gatesyn --version; laypnr -version; eqcheck --version
