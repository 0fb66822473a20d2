# Kapok-SC build and test

SHELL := /bin/bash
.DEFAULT_GOAL := all

BUILD ?= build
TOP := ksc_core
CORE_F := rtl/ksc_core.f

include tools/tools.mk
include syn/syn.mk

PYTHON ?= python3

# Parallel jobs of the test, coverage, mutant and proof runs: every core the machine gives
ifndef JOBS
JOBS := $(shell nproc 2>/dev/null || echo 2)
endif

# Job count of a sub-make: its own when run alone, none under a parallel make, whose job slots it then
# shares. Every stage of `make ci` draws on one count of JOBS that way.
SUB_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(1))

# Lint waivers, each with its reason:
#  SYNCASYNCNET  assertion disable-iff conditions read the asynchronous reset synchronously
VERILATOR_WAIVERS := -Wno-SYNCASYNCNET

.PHONY: all ci lint lint-verilator lint-slang elab test test-units mutants coverage formal clean

UNIT_TESTS := test-fma test-int test-cu test-sched test-scoreboard test-div test-fetch test-slot \
              test-safety test-rf test-wb test-mem test-launch

# Units whose mutant rows run in CI: every unit whose own tests pass
MUTANT_UNITS := fma int cu sched scoreboard div fetch slot safety rf wb mem launch
# Waived with their reasons in dv/mutants/README.rst, and survivors in the README's known issues
MUTANT_WAIVED := M01 M38
MUTANT_KNOWN :=
# Set to run only some rows, for example MUTANT_IDS=M08
MUTANT_IDS ?=

all: lint elab test

# What CI runs: every stage side by side on JOBS slots, the longest first, then one line per stage.
# A stage that fails does not stop the others, and fails the whole.
CI_STAGES := coverage test formal mutants lint elab
CI_BUILD := $(BUILD)/ci

.PHONY: $(addprefix ci-,$(CI_STAGES))

ci:
	@rm -rf $(CI_BUILD); mkdir -p $(CI_BUILD)
	@echo "== ci: $(CI_STAGES) side by side on $(JOBS) job slots"
	-@$(MAKE) --no-print-directory -k $(call SUB_JOBS,$(JOBS)) --output-sync=line $(addprefix ci-,$(CI_STAGES))
	@echo "== ci results"
	@fail=0; for stage in $(CI_STAGES); do \
	  rc=$$(cat $(CI_BUILD)/$$stage.rc 2>/dev/null || echo none); \
	  wall=$$(cat $(CI_BUILD)/$$stage.wall 2>/dev/null || echo "?"); \
	  if [ "$$rc" = 0 ]; then echo "  PASS $$stage ($$wall s)"; \
	  else echo "  FAIL $$stage (exit $$rc, $$wall s)"; fail=1; fi; \
	done; exit $$fail

$(addprefix ci-,$(CI_STAGES)): ci-%:
	@echo "== ci: $* started"; start=$$(date +%s); $(MAKE) --no-print-directory -k $*; rc=$$?; \
	echo $$rc > $(CI_BUILD)/$*.rc; echo $$(( $$(date +%s) - start )) > $(CI_BUILD)/$*.wall; \
	if [ $$rc = 0 ]; then echo "== ci: $* passed after $$(( $$(date +%s) - start )) s"; \
	else echo "== ci: $* failed (exit $$rc) after $$(( $$(date +%s) - start )) s"; fi; exit $$rc

# Sub-core counts at which lint and elab read the core: the default first, then one sub-core
CORE_SUBCORES := 2 1
LINT_VERILATOR_RUNS := $(addprefix lint-verilator-,$(CORE_SUBCORES))
LINT_SLANG_RUNS := $(addprefix lint-slang-,$(CORE_SUBCORES))
ELAB_RUNS := $(addprefix elab-,$(CORE_SUBCORES))

.PHONY: $(LINT_VERILATOR_RUNS) $(LINT_SLANG_RUNS) $(ELAB_RUNS)

lint: lint-verilator lint-slang

lint-verilator: $(LINT_VERILATOR_RUNS)

lint-slang: $(LINT_SLANG_RUNS)

$(LINT_VERILATOR_RUNS): lint-verilator-%:
	@echo "== lint: Verilator -Wall on $(TOP) with SubCores = $*"
	verilator --lint-only -Wall $(VERILATOR_WAIVERS) --top-module $(TOP) -GSubCores=$* -f $(CORE_F)

$(LINT_SLANG_RUNS): lint-slang-%:
	@echo "== lint: slang on $(TOP) with SubCores = $*"
	slang --top $(TOP) -G SubCores=$* -f $(CORE_F) --error-limit=50

elab: $(ELAB_RUNS)

$(ELAB_RUNS): elab-%:
	@echo "== elab: $(TOP) with SubCores = $* read whole for latches, loops and undriven or multiply driven nets"
	@mkdir -p $(BUILD)/elab
	$(ELAB_RUN) --top $(TOP) $(call ELAB_PARAM,SubCores,$*) $(ELAB_FLAGS) -f $(CORE_F)

test-units: $(UNIT_TESTS)

# Unit and top-level tests side by side, each unit in its own build folder, with the output of each
# kept together
test:
	@$(MAKE) --no-print-directory -k $(call SUB_JOBS,$(JOBS)) --output-sync=target test-units test-top

mutants:
	@echo "== mutants (deliberate test bugs, each on a copy of the tree)"
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.csv --units $(MUTANT_UNITS) \
	  --waived $(MUTANT_WAIVED) --known $(MUTANT_KNOWN) \
	  $(if $(MUTANT_IDS),--ids $(MUTANT_IDS)) --build $(BUILD)/mutants --jobs $(JOBS) --timeout 300

clean:
	rm -rf $(BUILD)

# Unit and top-level test fragments
include dv/fma/fma.mk
include dv/unit/sched/sched.mk
include dv/unit/div/div.mk
include dv/unit/cu/cu.mk
include dv/unit/int/int.mk
include dv/unit/slot/slot.mk
include dv/unit/safety/safety.mk
include dv/unit/rf/rf.mk
include dv/unit/fetch/fetch.mk
include dv/unit/scoreboard/scoreboard.mk
include dv/unit/wb/wb.mk
include dv/unit/mem/mem.mk
include dv/unit/launch/launch.mk
include dv/top.mk
include dv/coverage/coverage.mk
include formal/formal.mk
