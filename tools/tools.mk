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

# VERSIONS
tool_versions = poppy --version; gatesyn --version; laypnr -version; eqcheck --version
