# Synthesis and layout targets

FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

SYN_BUILD := $(BUILD)/synth
PNR_BUILD := $(BUILD)/pnr
SYN_THREADS ?= 4
SYN_SDC := syn/ksc_core.sdc
SYN_MACROS := fakeregfile_128x64

# Inner stages of synthesis beside the netlist, 1 to write them (hints for the equivalence check)
SYN_STAGES ?= 0

# Arrays above this many bits must be macros; a larger value is for trial runs only
SYN_MEMORY_MAX_BITS ?= 4096

# Slow corner RVT cells, the macro last because the first library sets the time unit
SYN_SLOW_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))

# Cells the platform keeps out of layout
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Sources. The macro models in rtl/macros are for simulation only and stay out, so that
# synthesis takes the Liberty cell of the same name.
SYN_PKG_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv
SYN_COMMON_FILES := $(wildcard rtl/common/*.sv)
SYN_CORE_FILES := $(SYN_PKG_FILES) $(SYN_COMMON_FILES) \
  $(filter-out rtl/pkg/% rtl/common/% rtl/macros/%,$(wildcard rtl/*/*.sv))

# One unit: its own folder beside the packages and common blocks
UNIT ?=
syn_unit_file = $(firstword $(filter-out rtl/macros/%,$(wildcard rtl/*/$(1).sv)))
syn_unit_files = $(SYN_PKG_FILES) $(SYN_COMMON_FILES) \
  $(filter-out rtl/common/% rtl/pkg/%,$(wildcard $(dir $(call syn_unit_file,$(1)))*.sv))

# Unit tops measured by synth-units
SYN_UNITS ?= ksc_fma_pipe ksc_int_pipe ksc_collector ksc_divergence ksc_fetch ksc_mem_pipe \
  ksc_regfile ksc_safety ksc_scheduler ksc_scoreboard ksc_slot_manager ksc_writeback \
  ksc_launch_dist ksc_done_merge

# Parameters of a unit top alone, as ksc_core sets them at its default of two sub-cores (name=value)
SYN_PARAMS_ksc_safety := SubCores=2
SYN_PARAMS_ksc_mem_pipe := SubCores=2
SYN_PARAMS_ksc_mem_queue := SubCores=2
SYN_PARAMS_ksc_mem_coalescer := SubCores=2
SYN_PARAMS_ksc_mem_table := SubCores=2
syn_unit_params = $(SYN_PARAMS_$(1))

SYN_SCRIPT_DEPS := $(SYN_SDC) $(SYNTH_SCRIPT) syn/syn.mk

# Synthesis command: top, sources, output folder, parameters of the top
syn_cmd = mkdir -p $(3) && set -o pipefail && \
  SYN_TOP=$(1) \
  SYN_SOURCES="$(2)" \
  SYN_PARAMS="$(4)" \
  SYN_INCDIRS=rtl/include \
  SYN_LIBS="$(SYN_SLOW_LIBS)" \
  SYN_DONT_USE="$(SYN_DONT_USE)" \
  SYN_SDC=$(SYN_SDC) \
  SYN_MACROS="$(SYN_MACROS)" \
  SYN_THREADS=$(SYN_THREADS) \
  SYN_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) \
  SYN_STAGES=$(SYN_STAGES) \
  SYN_OUT=$(3) \
  $(SYNTH_CMD) 2>&1 | tee $(3)/synth.log

.PHONY: synth synth-unit synth-units synth-resets pnr

# The whole core fails on a negative setup slack of its netlist, or on a summary without one
synth: $(SYN_BUILD)/$(TOP)/$(TOP).v
	@cat $(SYN_BUILD)/$(TOP)/summary.txt
	@awk '$$1 == "worst_setup_slack_ps" {found = 1; slack = $$2} \
	  END {if (!found) {print "synth: no setup slack in the summary"; exit 1} \
	       if (slack ~ /^-/ || slack + 0 < 0) {print "synth: setup slack " slack " ps is negative"; exit 1}}' \
	  $(SYN_BUILD)/$(TOP)/summary.txt

# Delete a netlist that a failed run may have left, so that no later target takes it
$(SYN_BUILD)/$(TOP)/$(TOP).v: $(SYN_CORE_FILES) $(SYN_SCRIPT_DEPS)
	@echo "== synth: $(TOP) at the slow corner, outputs in $(SYN_BUILD)/$(TOP)"
	@$(call syn_cmd,$(TOP),$(SYN_CORE_FILES),$(SYN_BUILD)/$(TOP)) || { rm -f $@; exit 1; }

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>"; exit 1; }
	@test -n "$(call syn_unit_file,$(UNIT))" || { echo "synth-unit: no file rtl/*/$(UNIT).sv"; exit 1; }
	@echo "== synth: $(UNIT) alone at the slow corner, outputs in $(SYN_BUILD)/$(UNIT)"
	@$(call syn_cmd,$(UNIT),$(call syn_unit_files,$(UNIT)),$(SYN_BUILD)/$(UNIT),$(call syn_unit_params,$(UNIT)))
	@cat $(SYN_BUILD)/$(UNIT)/summary.txt

# Synthesize every unit alone and collect one line each; a unit that fails is listed and fails the target
synth-units:
	@mkdir -p $(SYN_BUILD)
	@failed=""; \
	$(foreach unit,$(SYN_UNITS),echo "== synth: $(unit)"; rm -f $(SYN_BUILD)/$(unit)/summary.txt; \
	  ( $(call syn_cmd,$(unit),$(call syn_unit_files,$(unit)),$(SYN_BUILD)/$(unit),$(call syn_unit_params,$(unit))) ) \
	  > /dev/null 2>&1 \
	  || failed="$$failed $(unit)";) \
	printf "%-18s %7s %9s %8s %8s %8s  %s\n" unit cells area_um2 slack_ps reg_ps est_ps "worst path" \
	  > $(SYN_BUILD)/units.txt; \
	for unit in $(SYN_UNITS); do \
	  summary=$(SYN_BUILD)/$$unit/summary.txt; \
	  if [ ! -f $$summary ]; then \
	    printf "%-18s failed, see %s\n" $$unit $(SYN_BUILD)/$$unit/synth.log >> $(SYN_BUILD)/units.txt; \
	    continue; \
	  fi; \
	  awk -v unit=$$unit '{v[$$1] = $$2} END {printf "%-18s %7s %9s %8s %8s %8s  %s -> %s\n", unit, v["cells"], \
	    v["area_um2"], v["worst_setup_slack_ps"], v["internal_setup_slack_ps"], v["estimate_setup_slack_ps"], \
	    v["worst_path_from"], v["worst_path_to"]}' $$summary >> $(SYN_BUILD)/units.txt; \
	done; \
	cat $(SYN_BUILD)/units.txt; \
	test -z "$$failed" || { echo "synthesis failed for:$$failed"; exit 1; }

# Combinational paths from input to output ports of every unit, checked against doc/architecture.rst
BOUNDARY_BUILD := $(BUILD)/boundary
BOUNDARY_JOBS ?= 1

# Unit netlists for the boundary check, synthesized again only when a source or the script changes
define syn_unit_rule
$(SYN_BUILD)/$(1)/$(1).v: $(call syn_unit_files,$(1)) $(SYN_SCRIPT_DEPS)
	@echo "== synth: $(1) alone, log in $(SYN_BUILD)/$(1)/synth.log"
	@$$(call syn_cmd,$(1),$(call syn_unit_files,$(1)),$(SYN_BUILD)/$(1),$(call syn_unit_params,$(1))) > /dev/null

# Paths of one unit from its netlist
$(BOUNDARY_BUILD)/$(1).paths: $(SYN_BUILD)/$(1)/$(1).v syn/boundary_paths.tcl
	@echo "== boundary: paths through $(1), log in $(BOUNDARY_BUILD)/$(1).log"
	@BOUNDARY_TOP=$(1) BOUNDARY_NETLIST=$$< BOUNDARY_OUT=$$@.new BOUNDARY_LIBS="$(SYN_SLOW_LIBS)" \
	  $(STA_RUN) syn/boundary_paths.tcl > $(BOUNDARY_BUILD)/$(1).log 2>&1 \
	  || { tail -5 $(BOUNDARY_BUILD)/$(1).log; exit 1; }
	@mv $$@.new $$@
endef
$(foreach unit,$(SYN_UNITS),$(eval $(call syn_unit_rule,$(unit))))
.PHONY: boundary

boundary:
	@mkdir -p $(BOUNDARY_BUILD)
	@rm -f $(addprefix $(BOUNDARY_BUILD)/,$(addsuffix .paths,$(SYN_UNITS)))
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(BOUNDARY_JOBS) \
	  $(addprefix $(BOUNDARY_BUILD)/,$(addsuffix .paths,$(SYN_UNITS)))
	@$(PYTHON) syn/boundary.py --core rtl/core/ksc_core.sv rtl/core/ksc_subcore.sv --doc doc/architecture.rst \
	  --build $(BOUNDARY_BUILD) --units $(SYN_UNITS)

# Registers behind each reset driver in the netlist of the last whole-core synthesis
synth-resets:
	@test -f $(SYN_BUILD)/$(TOP)/$(TOP).v || { echo "synth-resets: no netlist, run make synth first"; exit 1; }
	@$(PYTHON) syn/reset_fanout.py $(SYN_BUILD)/$(TOP)/$(TOP).v

# Layout of one design (PNR_DESIGN, ksc_core by default) from its own synthesized netlist
PNR_DESIGN ?= $(TOP)
PNR_NETLIST = $(SYN_BUILD)/$(PNR_DESIGN)/$(PNR_DESIGN).v
PNR_CORES ?= 2

# Units laid out one by one, the longest first. The register file is laid out as one of its four banks and
# its control block, and the memory pipe as its five sub-modules.
PNR_UNITS ?= ksc_divergence ksc_rf_bank ksc_collector ksc_mem_ldbuf ksc_fma_pipe ksc_mem_table \
  ksc_int_pipe ksc_mem_queue ksc_slot_manager ksc_fetch ksc_writeback ksc_mem_tracker ksc_mem_coalescer \
  ksc_scoreboard ksc_rf_ctrl ksc_safety ksc_scheduler ksc_launch_dist ksc_done_merge

# Clock tree insertion delay that the port constraints assume, in ps (see syn/ksc_core.sdc)
PNR_CLOCK_INSERTION ?= $(if $(filter $(TOP),$(PNR_DESIGN)),700,250)

PNR_RESULTS = $(abspath $(PNR_BUILD))/results/asap7/$(PNR_DESIGN)/base
PNR_REPORTS = $(abspath $(PNR_BUILD))/reports/asap7/$(PNR_DESIGN)/base
PNR_LOGS = $(abspath $(PNR_BUILD))/logs/asap7/$(PNR_DESIGN)/base
PNR_OBJECTS = $(abspath $(PNR_BUILD))/objects/asap7/$(PNR_DESIGN)/base

# Detailed routing of designs with macros is done by OpenROAD's router (see tools/README.rst).
# PNR_MACRO_STANDIN=0 routes them like any other design.
PNR_MACRO_ROUTER ?= $(shell command -v openroad)

# Route the tag table and the divergence unit by the flow's own router and mend what it leaves at the
# macro pins, because the stand-in had not finished its first round after 37 minutes on the table and
# ran out of memory at 9.2 GB in its second round on the divergence unit
ifneq ($(filter ksc_mem_table ksc_divergence,$(PNR_DESIGN)),)
  PNR_MACRO_STANDIN ?= 0
  PNR_MEND_FLOW_ROUTE ?= 1
endif
PNR_MACRO_STANDIN ?= 1
pnr_has_macros = $(if $(filter 1,$(PNR_MACRO_STANDIN)),$(shell grep -qE '^ *($(subst $(space),|,$(SYN_MACROS))) ' \
  $(PNR_NETLIST) 2>/dev/null && echo yes))

# PNR_MEND_FLOW_ROUTE=1 mends the flow's own detailed routing in 5_2_route.odb before the steps after it,
# as the stand-in's routing is mended once it is read back
PNR_MEND_FLOW_ROUTE ?= 0

pnr_flow = KSC_CLOCK_INSERTION=$(PNR_CLOCK_INSERTION) TMPDIR=/tmp $(PNR_FLOW) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  DESIGN_NAME=$(PNR_DESIGN) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
  SDC_FILE=$(abspath $(SYN_SDC)) \
  WORK_HOME=$(abspath $(PNR_BUILD)) \
  NUM_CORES=$(PNR_CORES) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr-layout pnr-unit pnr-route-macros pnr-mend-route pnr-report pnr-checks pnr-drc

# Lay out the netlist that synthesis has already written for PNR_DESIGN
pnr-layout:
	@command -v $(PNR_RUN) > /dev/null || { echo "pnr: the router is not installed"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run synthesis first"; exit 1; }
	@mkdir -p $(PNR_RESULTS) $(PNR_LOGS) $(PNR_REPORTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "== pnr: $(PNR_DESIGN) through the stock flow, outputs in $(PNR_BUILD)"
	@if [ "$(pnr_has_macros)" = yes ]; then \
	  echo "-- $(PNR_DESIGN) has macros: global routing, then detailed routing by OpenROAD"; \
	  $(pnr_flow) grt && $(MAKE) --no-print-directory pnr-route-macros PNR_DESIGN=$(PNR_DESIGN) && \
	  $(pnr_flow) finish; \
	elif [ "$(PNR_MEND_FLOW_ROUTE)" = 1 ]; then \
	  $(pnr_flow) 5_2_route && $(MAKE) --no-print-directory pnr-mend-route PNR_DESIGN=$(PNR_DESIGN) && \
	  $(pnr_flow) finish; \
	else \
	  $(pnr_flow) finish; \
	fi
	@$(MAKE) --no-print-directory pnr-checks PNR_DESIGN=$(PNR_DESIGN)

# Hand the global routing to OpenROAD's detailed router as DEF and read its result back
pnr-route-macros:
	@test -x "$(PNR_MACRO_ROUTER)" || { echo "pnr: OpenROAD is not installed"; exit 1; }
	@echo "-- $(PNR_DESIGN): global routing to DEF"
	@$(pnr_flow) 5_1_grt.odb.def
	@if [ $(PNR_RESULTS)/5_2_route.def -nt $(PNR_RESULTS)/5_1_grt.odb ]; then \
	  echo "-- $(PNR_DESIGN): 5_2_route.def is newer than the global routing and is kept"; \
	else \
	  echo "-- $(PNR_DESIGN): detailed routing by OpenROAD, log in $(PNR_LOGS)/5_2_route.log"; \
	  $(pnr_flow) run OPENROAD_EXE=$(PNR_MACRO_ROUTER) RUN_SCRIPT=$(CURDIR)/syn/detail_route.tcl \
	    RUN_LOG_NAME_STEM=5_2_route > /dev/null; \
	fi
	@echo "-- $(PNR_DESIGN): routed DEF back to the database and mended, log in $(PNR_LOGS)/5_2_read_route.log"
	@$(pnr_flow) run RUN_SCRIPT=$(CURDIR)/syn/read_route.tcl RUN_LOG_NAME_STEM=5_2_read_route > /dev/null
	@test -f $(PNR_RESULTS)/5_2_route.odb || { echo "pnr: detailed routing left no 5_2_route.odb"; exit 1; }

# Mend the flow's detailed routing in its own database
pnr-mend-route:
	@test -f $(PNR_RESULTS)/5_2_route.odb || { echo "pnr: no 5_2_route.odb to mend"; exit 1; }
	@echo "-- $(PNR_DESIGN): detailed routing mended in 5_2_route.odb, log in $(PNR_LOGS)/5_2_mend_route.log"
	@$(pnr_flow) run RUN_SCRIPT=$(CURDIR)/syn/mend_flow_route.tcl RUN_LOG_NAME_STEM=5_2_mend_route > /dev/null
	@grep -h "route markers left" $(PNR_LOGS)/5_2_mend_route.log
	@grep -q "^wrote .*5_2_route.odb" $(PNR_LOGS)/5_2_mend_route.log || { echo "pnr: the mend wrote no database"; exit 1; }

# Per-corner timing, router DRC and unrouted nets of the finished layout
pnr-checks:
	@echo "-- $(PNR_DESIGN): checks of the final layout"
	@$(pnr_flow) run RUN_SCRIPT=$(CURDIR)/syn/layout_checks.tcl RUN_LOG_NAME_STEM=7_checks > /dev/null
	@$(PYTHON) syn/pnr_report.py --work $(PNR_BUILD) $(PNR_DESIGN)

# Design rules of a finished layout by two more checkers: OpenROAD's on the final DEF and the platform's
# KLayout deck on the final GDS. Each part can be run alone, and pnr-drc runs both and fails when either
# fails, leaves no report or finds a violation.
PNR_KLAYOUT_DRC := $(ASAP7_DIR)/drc/asap7.lydrc
PNR_KLAYOUT_TIMEOUT ?= 10800
PNR_DRC_GDS = $(PNR_OBJECTS)/7_drc_klayout.gds

# The deck's latch-up rule, which sizes the active area of every transistor by 30 um, has not ended on any
# unit. PNR_DRC_LEAVE_OUT names layers to delete from the copy that the deck reads (11/0 takes out ACTIVE and
# so every rule on it), and PNR_DRC_FLAT=1 flattens that copy. Both are off by default, so the full deck runs.
PNR_DRC_LEAVE_OUT ?=
PNR_DRC_FLAT ?= 0

.PHONY: pnr-drc-openroad pnr-drc-klayout

pnr-drc:
	@status=0; \
	$(MAKE) --no-print-directory pnr-drc-openroad PNR_DESIGN=$(PNR_DESIGN) || status=1; \
	$(MAKE) --no-print-directory pnr-drc-klayout PNR_DESIGN=$(PNR_DESIGN) || status=1; \
	exit $$status

pnr-drc-openroad:
	@test -f $(PNR_RESULTS)/6_final.def || { echo "pnr-drc: no final layout $(PNR_RESULTS)/6_final.def"; exit 1; }
	@test -x "$(PNR_MACRO_ROUTER)" || { echo "pnr-drc: OpenROAD is not installed"; exit 1; }
	@echo "-- $(PNR_DESIGN): design rules by OpenROAD, report in $(PNR_REPORTS)/7_drc_openroad_confirmed.rpt"
	@rm -f $(PNR_LOGS)/7_drc_openroad.log $(PNR_REPORTS)/7_drc_openroad.rpt $(PNR_REPORTS)/7_drc_openroad_confirmed.rpt
	@start=$$(date +%s); \
	$(pnr_flow) run OPENROAD_EXE=$(PNR_MACRO_ROUTER) RUN_SCRIPT=$(CURDIR)/syn/final_drc.tcl \
	  RUN_LOG_NAME_STEM=7_drc_openroad > /dev/null; rc=$$?; \
	echo "   exit $$rc after $$(( $$(date +%s) - start )) s"; \
	test $$rc = 0 || { echo "pnr-drc: OpenROAD's check failed, see $(PNR_LOGS)/7_drc_openroad.log"; exit 1; }
	@$(PYTHON) syn/drc_summary.py openroad $(PNR_LOGS)/7_drc_openroad.log \
	  $(PNR_REPORTS)/7_drc_openroad_confirmed.rpt

# The flow writes some port pins on the pin datatype alone, which the deck does not read, so the deck runs on
# a copy with the pins on the drawing layers. A run that ends on its time limit fails.
pnr-drc-klayout:
	@test -f $(PNR_RESULTS)/6_final.gds || { echo "pnr-drc: no final layout $(PNR_RESULTS)/6_final.gds"; exit 1; }
	@command -v klayout > /dev/null || { echo "pnr-drc: KLayout is not installed"; exit 1; }
	@test -x /usr/bin/time || { echo "pnr-drc: /usr/bin/time is not installed"; exit 1; }
	@mkdir -p $(PNR_OBJECTS) $(PNR_LOGS) $(PNR_REPORTS)
	@rm -f $(PNR_REPORTS)/7_drc_klayout.lyrdb $(PNR_DRC_GDS)
	@$(PYTHON) syn/drc_gds.py $(PNR_RESULTS)/6_final.gds $(PNR_DRC_GDS) $(if $(filter 1,$(PNR_DRC_FLAT)),--flatten) \
	  $(if $(strip $(PNR_DRC_LEAVE_OUT)),--leave-out $(PNR_DRC_LEAVE_OUT)) > $(PNR_LOGS)/7_drc_gds.log 2>&1 \
	  || { tail -3 $(PNR_LOGS)/7_drc_gds.log; exit 1; }
	@grep -h "^pin_\|^layer_left_out\|^flattened" $(PNR_LOGS)/7_drc_gds.log
	@echo "-- $(PNR_DESIGN): design rules by KLayout, report in $(PNR_REPORTS)/7_drc_klayout.lyrdb"
	@start=$$(date +%s); \
	/usr/bin/time -f "peak_memory_kb %M" timeout -k 60 $(PNR_KLAYOUT_TIMEOUT) \
	  klayout -zz -rd in_gds=$(PNR_DRC_GDS) -rd report_file=$(PNR_REPORTS)/7_drc_klayout.lyrdb \
	  -r $(PNR_KLAYOUT_DRC) > $(PNR_LOGS)/7_drc_klayout.log 2>&1; rc=$$?; \
	echo "   exit $$rc after $$(( $$(date +%s) - start )) s, $$(grep -h '^peak_memory_kb' $(PNR_LOGS)/7_drc_klayout.log)"; \
	rm -f $(PNR_DRC_GDS); \
	test $$rc = 0 || { echo "pnr-drc: KLayout's deck did not finish, see $(PNR_LOGS)/7_drc_klayout.log"; exit 1; }
	@$(PYTHON) syn/drc_summary.py klayout $(PNR_REPORTS)/7_drc_klayout.lyrdb

# Synthesize and lay out one unit
pnr-unit:
	@test -n "$(filter-out $(TOP),$(PNR_DESIGN))" || { echo "pnr-unit: give PNR_DESIGN=<module>"; exit 1; }
	@rm -rf $(PNR_RESULTS) $(PNR_REPORTS) $(PNR_LOGS) $(PNR_OBJECTS)
	@$(MAKE) --no-print-directory synth-unit UNIT=$(PNR_DESIGN) SYN_STAGES=1 > /dev/null
	@$(MAKE) --no-print-directory pnr-layout PNR_DESIGN=$(PNR_DESIGN)

pnr-report:
	@$(PYTHON) syn/pnr_report.py --work $(PNR_BUILD) $(PNR_UNITS)

# Equivalence of a routed unit netlist with its RTL. The stages of synthesis guide the check only while the
# unit's synthesized netlist is still the one that layout read.
EQ_BUILD := $(BUILD)/eq
EQ_DESIGN ?= $(PNR_DESIGN)
EQ_STAGES = $(abspath $(SYN_BUILD)/$(EQ_DESIGN)/stages)
eq_hints = $(shell test -d $(EQ_STAGES) && cmp -s $(SYN_BUILD)/$(EQ_DESIGN)/$(EQ_DESIGN).v \
  $(PNR_RESULTS)/1_2_yosys.v && echo $(EQ_STAGES))

.PHONY: eq-unit gl-smoke gl-reset-x

eq-unit:
	@test -n "$(filter-out $(TOP),$(EQ_DESIGN))" || { echo "eq-unit: give PNR_DESIGN=<module>"; exit 1; }
	@test -f $(PNR_RESULTS)/6_final.v || { echo "eq-unit: no routed netlist $(PNR_RESULTS)/6_final.v"; exit 1; }
	@echo "== eq: routed $(EQ_DESIGN) against its RTL, outputs in $(EQ_BUILD)/$(EQ_DESIGN)"
	@echo "-- $(if $(eq_hints),with the stages of synthesis as hints,without hints: no stages of the netlist that layout read)"
	@$(call eq_cmd,$(EQ_DESIGN),$(abspath $(call syn_unit_files,$(EQ_DESIGN))),$(PNR_RESULTS)/6_final.v,$(abspath $(EQ_BUILD)/$(EQ_DESIGN)),$(SYN_SLOW_LIBS),clk_i,$(eq_hints),$(call syn_unit_params,$(EQ_DESIGN)))

# Gate-level runs of the synthesized core with the PDK's cell models and the macro model
GL_BUILD := $(BUILD)/gl
GL_NETLIST := $(SYN_BUILD)/$(TOP)/$(TOP).v
GL_CELLS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GL_RTL := +incdir+rtl/include $(SYN_PKG_FILES) $(addprefix rtl/macros/,$(addsuffix .sv,$(SYN_MACROS)))
GL_TIMEOUT ?= 7200

gl_check = @test -f $(GL_NETLIST) || { echo "$@: no netlist $(GL_NETLIST), run make synth first"; exit 1; }

# Top-level test on the netlist, smoke unless GL_TEST names another of the top-level tests
GL_TEST ?= smoke

gl-smoke:
	$(gl_check)
	@mkdir -p $(GL_BUILD)
	@echo "== gate-level test $(GL_TEST) of $(GL_NETLIST), log in $(GL_BUILD)/$(GL_TEST).log"
	@# Leave out the property binds, which reach into unit instances that the flat netlist does not have
	@grep -v '^formal/' $(TB_F) > $(GL_BUILD)/tb_gl.f
	@start=$$(date +%s); \
	timeout $(GL_TIMEOUT) $(SIM_RUN) $(GL_SIM_FLAGS) +define+KSC_GATE_LEVEL $(GL_RTL) $(GL_NETLIST) $(GL_CELLS) -f $(GL_BUILD)/tb_gl.f \
	  --top ksc_tb $(ARGS_$(GL_TEST)) > $(GL_BUILD)/$(GL_TEST).log 2>&1; rc=$$?; \
	echo "   exit $$rc after $$(( $$(date +%s) - start )) s"; \
	grep -h "^TEST " $(GL_BUILD)/$(GL_TEST).log; \
	test $$rc = 0 && grep -q "^TEST .* PASSED" $(GL_BUILD)/$(GL_TEST).log

# Leave reset from unknown values with every control output known
gl-reset-x:
	$(gl_check)
	@mkdir -p $(GL_BUILD)
	@echo "== gate-level reset from unknown values, log in $(GL_BUILD)/reset_x.log"
	@start=$$(date +%s); \
	timeout $(GL_TIMEOUT) $(SIM_RUN) $(GL_SIM_FLAGS) $(GL_RTL) $(GL_NETLIST) $(GL_CELLS) dv/gl/ksc_reset_x_tb.sv \
	  --top ksc_reset_x_tb > $(GL_BUILD)/reset_x.log 2>&1; rc=$$?; \
	echo "   exit $$rc after $$(( $$(date +%s) - start )) s"; \
	grep -h "^TEST " $(GL_BUILD)/reset_x.log; \
	test $$rc = 0 && grep -q "^TEST .* PASSED" $(GL_BUILD)/reset_x.log

# Release layout. Every unit of PNR_UNITS is synthesized alone, laid out, checked and proved equal to its
# RTL, PNR_JOBS at a time, and the netlist of the whole core runs the gate-level smoke test and leaves reset
# from unknown values. The target fails when any of these fails or leaves no result.
PNR_JOBS ?= 3
PNR_RUNS = $(PNR_BUILD)/runs
PNR_RUN_DEPS := syn/syn.mk syn/config.mk $(SYN_SDC) $(wildcard syn/*.tcl syn/*.py syn/*.awk syn/budgets/*) \
  $(wildcard rtl/include/*) tools/tools.mk $(wildcard tools/*.tcl)

# Units whose routing holds 6 GB or more run one after another in a lane of their own, on more threads, so
# that three layouts at once stay within 24 GB. The longest start first.
PNR_LARGE_UNITS ?= ksc_divergence ksc_rf_bank ksc_collector
PNR_LARGE_CORES ?= 4
PNR_LANE_UNITS = $(filter $(PNR_UNITS),$(PNR_LARGE_UNITS))
PNR_SMALL_UNITS = $(filter-out $(PNR_LARGE_UNITS),$(PNR_UNITS))
PNR_GL_RUNS ?= gl-smoke gl-reset-x

.PHONY: pnr pnr-lane-large

# Start from no stamps, so that every run of the release lays out and proves every unit again
pnr:
	@command -v $(PNR_RUN) > /dev/null || { echo "pnr: the router is not installed"; exit 1; }
	@rm -rf $(PNR_RUNS)
	@mkdir -p $(PNR_RUNS)
	@echo "== pnr: $(words $(PNR_UNITS)) units laid out alone, $(PNR_JOBS) at a time, logs in $(PNR_RUNS)"
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-lane-large \
	  $(addprefix $(PNR_RUNS)/,$(addsuffix .done,$(PNR_SMALL_UNITS) $(PNR_GL_RUNS))) || status=1; \
	echo "== pnr results"; \
	$(PYTHON) syn/pnr_report.py --work $(PNR_BUILD) --runs $(PNR_RUNS) --gate-level $(PNR_GL_RUNS) -- $(PNR_UNITS) \
	  || status=1; \
	exit $$status

pnr-lane-large:
	@failed=0; \
	for unit in $(PNR_LANE_UNITS); do \
	  $(MAKE) --no-print-directory $(PNR_RUNS)/$$unit.done PNR_CORES=$(PNR_LARGE_CORES) || failed=1; \
	done; \
	exit $$failed

# One unit: layout, then the proof of its routed netlist. The exit status of each is kept for the report,
# and the stamp is written only when both pass. The flow's own makefile runs one step at a time and stops
# at its first error (-j1 -S), because a side output of one of its steps has no rule of its own and a
# parallel make asks for it before the step has written it.
define pnr_run_rule
$(PNR_RUNS)/$(1).done: $(call syn_unit_files,$(1)) $(PNR_RUN_DEPS)
	@mkdir -p $(PNR_RUNS)
	@rm -f $$@ $(PNR_RUNS)/$(1).layout_rc $(PNR_RUNS)/$(1).eq_rc
	@echo "-- pnr: $(1) on $$(PNR_CORES) threads, log in $(PNR_RUNS)/$(1).log"
	@start=$$$$(date +%s); \
	$$(MAKE) --no-print-directory -j1 -S pnr-unit PNR_DESIGN=$(1) SYN_THREADS=$$(PNR_CORES) > $(PNR_RUNS)/$(1).log 2>&1; \
	layout_rc=$$$$?; echo $$$$layout_rc > $(PNR_RUNS)/$(1).layout_rc; \
	eq_rc=none; \
	if [ $$$$layout_rc = 0 ]; then \
	  $$(MAKE) --no-print-directory -j1 -S eq-unit PNR_DESIGN=$(1) >> $(PNR_RUNS)/$(1).log 2>&1; \
	  eq_rc=$$$$?; echo $$$$eq_rc > $(PNR_RUNS)/$(1).eq_rc; \
	fi; \
	echo "-- pnr: $(1) layout exit $$$$layout_rc, proof exit $$$$eq_rc, after $$$$(( $$$$(date +%s) - start )) s"; \
	test $$$$layout_rc = 0 && test $$$$eq_rc = 0 && touch $$@
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_run_rule,$(unit))))

# Gate-level runs of the whole core's netlist, which make synth writes
define pnr_gl_rule
$(PNR_RUNS)/$(1).done: $(GL_NETLIST) $(PNR_RUN_DEPS)
	@mkdir -p $(PNR_RUNS)
	@rm -f $$@
	@echo "-- pnr: $(1) on the netlist of $(TOP), log in $(PNR_RUNS)/$(1).log"
	@$$(MAKE) --no-print-directory -j1 -S $(1) > $(PNR_RUNS)/$(1).log 2>&1; rc=$$$$?; \
	echo "-- pnr: $(1) exit $$$$rc"; \
	test $$$$rc = 0 && touch $$@
endef
$(foreach run,$(PNR_GL_RUNS),$(eval $(call pnr_gl_rule,$(run))))
