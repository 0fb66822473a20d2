# Tool commands for the project Makefile

# Simulator
SIM_RUN := poppy sim
SIM_FLAGS := --threads 1
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)
SIM_DPI_LIB := -sv_lib

# Design elaboration check (latches, loops, undriven and multiply driven nets)
ELAB_RUN := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches --portable

# Synthesis (settings reach the script through SYN_* variables of the environment)
SYNTH_RUN := gatesyn
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_CMD = $(SYNTH_RUN) $(SYNTH_SCRIPT)

# Place and route under OpenROAD-flow-scripts, with the router in place of openroad
PNR_RUN := laypnr
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$$(command -v $(PNR_RUN))

# Fail early on a machine without the tools
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	  echo "found $$tool"; \
	done
