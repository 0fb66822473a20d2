# Tool commands for the project Makefile

# Simulator
SIM_RUN := poppy sim
SIM_FLAGS := --threads 1 --build-threads 1
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)
# Keep the compiled build in a folder, for later runs of the same sources and options
SIM_CACHE = --cache $(1)

# Design elaboration check (latches, loops, undriven and multiply driven nets)
ELAB_RUN := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches --portable
# A parameter of the top: name, then value
ELAB_PARAM = -G $(1)=$(2)

# Synthesis (settings reach the script through SYN_* variables of the environment)
SYNTH_RUN := gatesyn
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_CMD = $(SYNTH_RUN) $(SYNTH_SCRIPT)

# Static timing of a unit netlist alone, for the boundary check
STA_RUN := sta -no_splash -exit

# Place and route under OpenROAD-flow-scripts, with the router in place of openroad. Every step that
# times the design first splits it into one mode per corner, whose virtual clock follows that corner's
# clock tree (align_port_clock.tcl). Routing that comes back as DEF, and the router's own routing with
# PNR_MEND_FLOW_ROUTE=1, is mended by the router's finish_route (mend_route.tcl). The checks of a
# finished layout count its open nets by the router's check_wiring (wiring_check.tcl).
PNR_RUN := laypnr
PNR_TIMED_STEPS := FLOORPLAN GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE \
  FINAL_REPORT
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$$(command -v $(PNR_RUN)) \
  $(foreach step,$(PNR_TIMED_STEPS),PRE_$(step)_TCL=$(CURDIR)/tools/align_port_clock.tcl) \
  PNR_MEND_ROUTE_TCL=$(CURDIR)/tools/mend_route.tcl \
  PNR_WIRING_CHECK_TCL=$(CURDIR)/tools/wiring_check.tcl

# Fail early on a machine without the tools
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	  echo "found $$tool"; \
	done

# Gate-level simulation: cell models without their timing, from unknown values
GL_SIM_FLAGS := -nospecify --threads 2

# Equivalence of a netlist with its RTL. The checker refuses paths through links and inputs in its own
# folder, so it runs in the real work folder with the reference and the netlist one folder below.
# Arguments: top, RTL sources, netlist, work folder, Liberty files, clock, the stages folder of the
# synthesis that wrote the netlist, if any, which the checker takes as hints, and the parameters of the top
# as name=value
EQ_WALL_S ?= 3600
eq_cmd = rm -rf $(4) && mkdir -p $(4)/in && \
  gatesyn ref --top $(1) -I rtl/include --ignore-assertions $(addprefix -G ,$(8)) $(addprefix --lib ,$(5)) \
    --findings $(4)/in/findings.txt -o $(4)/in/ref.v $(2) > $(4)/ref.log 2>&1 && \
  cp $(3) $(4)/in/net.v && \
  $(if $(7),cp -r $(7) $(4)/in/st && )\
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(1)'"; \
    echo "verilog_design2_top: '$(1)'"; \
    echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(5),'$(abspath $(lib))'))]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['$(6)']"; \
    echo "report_json: 'report.json'"; \
    echo "budget_wall_s: $(EQ_WALL_S)"; \
    $(if $(7),echo "hints: ['in/st']";) \
    echo "threads: 2"; } > $(4)/job.yaml && \
  cd $$(realpath $(4)) && eqcheck --config job.yaml > eq.log 2>&1; \
  rc=$$?; tail -1 $(4)/eq.log 2>/dev/null; exit $$rc
comma := ,
space := $(subst ,, )
