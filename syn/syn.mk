# Synthesis and layout targets

FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

SYN_BUILD := $(BUILD)/synth
PNR_BUILD := $(BUILD)/pnr
SYN_THREADS ?= 4
SYN_SDC := syn/ksc_core.sdc
SYN_MACROS := fakeregfile_128x64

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
  ksc_regfile ksc_safety ksc_scheduler ksc_scoreboard ksc_slot_manager ksc_writeback

SYN_SCRIPT_DEPS := $(SYN_SDC) $(SYNTH_SCRIPT) syn/syn.mk

# Synthesis command: top, sources, output folder
syn_cmd = mkdir -p $(3) && set -o pipefail && \
  SYN_TOP=$(1) \
  SYN_SOURCES="$(2)" \
  SYN_INCDIRS=rtl/include \
  SYN_LIBS="$(SYN_SLOW_LIBS)" \
  SYN_DONT_USE="$(SYN_DONT_USE)" \
  SYN_SDC=$(SYN_SDC) \
  SYN_MACROS="$(SYN_MACROS)" \
  SYN_THREADS=$(SYN_THREADS) \
  SYN_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) \
  SYN_OUT=$(3) \
  $(SYNTH_CMD) 2>&1 | tee $(3)/synth.log

.PHONY: synth synth-unit synth-units synth-resets pnr

synth: $(SYN_BUILD)/$(TOP)/$(TOP).v
	@cat $(SYN_BUILD)/$(TOP)/summary.txt

$(SYN_BUILD)/$(TOP)/$(TOP).v: $(SYN_CORE_FILES) $(SYN_SCRIPT_DEPS)
	@echo "== synth: $(TOP) at the slow corner, outputs in $(SYN_BUILD)/$(TOP)"
	@$(call syn_cmd,$(TOP),$(SYN_CORE_FILES),$(SYN_BUILD)/$(TOP))

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>"; exit 1; }
	@test -n "$(call syn_unit_file,$(UNIT))" || { echo "synth-unit: no file rtl/*/$(UNIT).sv"; exit 1; }
	@echo "== synth: $(UNIT) alone at the slow corner, outputs in $(SYN_BUILD)/$(UNIT)"
	@$(call syn_cmd,$(UNIT),$(call syn_unit_files,$(UNIT)),$(SYN_BUILD)/$(UNIT))
	@cat $(SYN_BUILD)/$(UNIT)/summary.txt

# Synthesize every unit alone and collect one line each; a unit that fails is listed and fails the target
synth-units:
	@mkdir -p $(SYN_BUILD)
	@failed=""; \
	$(foreach unit,$(SYN_UNITS),echo "== synth: $(unit)"; rm -f $(SYN_BUILD)/$(unit)/summary.txt; \
	  ( $(call syn_cmd,$(unit),$(call syn_unit_files,$(unit)),$(SYN_BUILD)/$(unit)) ) > /dev/null 2>&1 \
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

# Registers behind each reset driver in the netlist of the last whole-core synthesis
synth-resets:
	@test -f $(SYN_BUILD)/$(TOP)/$(TOP).v || { echo "synth-resets: no netlist, run make synth first"; exit 1; }
	@$(PYTHON) syn/reset_fanout.py $(SYN_BUILD)/$(TOP)/$(TOP).v

# Layout of one design (PNR_DESIGN, ksc_core by default) from its own synthesized netlist
PNR_DESIGN ?= $(TOP)
PNR_NETLIST := $(SYN_BUILD)/$(PNR_DESIGN)/$(PNR_DESIGN).v

# Clock tree insertion delay that the port constraints assume, in ps (see syn/ksc_core.sdc)
PNR_CLOCK_INSERTION ?= $(if $(filter $(TOP),$(PNR_DESIGN)),700,250)

pnr:
	@command -v $(PNR_RUN) > /dev/null || { echo "pnr: the router is not installed"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run synthesis first"; exit 1; }
	@mkdir -p $(PNR_BUILD)
	@echo "== pnr: $(PNR_DESIGN) through the stock flow, outputs in $(PNR_BUILD)"
	KSC_CLOCK_INSERTION=$(PNR_CLOCK_INSERTION) $(PNR_FLOW) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(PNR_DESIGN) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	  SDC_FILE=$(abspath $(SYN_SDC)) \
	  WORK_HOME=$(abspath $(PNR_BUILD)) \
	  NUM_CORES=$(SYN_THREADS)
