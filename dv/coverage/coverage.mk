# Line, branch and cover-point coverage of the top-level tests

CORE_F ?= rtl/ksc_core.f
COV_BUILD ?= $(or $(BUILD),build)/coverage
COV_OBJ := $(COV_BUILD)/obj
COV_BIN := $(COV_OBJ)/Vksc_tb
COV_JOBS ?= $(or $(JOBS),2)
COV_LINE_MIN ?= 90
COV_BRANCH_MIN ?= 90
COV_EXCLUSIONS := dv/coverage/exclusions.txt

# Known issues, reported on every run without failing it: a test name, line, branch or cover:<name>
COV_KNOWN_ISSUES ?=

# Verilator writes the C++ model and its makefile, and a make of our own compiles it, so that the
# compile shares the job slots of the make that runs it. Split the model into COV_GROUPS files, to
# spread their compile over the slots.
COV_GROUPS ?= 24
COV_VERILATOR_FLAGS := --cc --exe --main --timing --coverage-line --coverage-user --x-assign fast \
  --x-initial unique -Wno-fatal -Wno-lint -Wno-style --top-module ksc_tb --output-groups $(COV_GROUPS)
# Optimize only the code that runs every cycle, which runs the tests four times faster than -O0
# and keeps the build short
COV_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Verilator seed and plusargs of each top-level test, random_init_* from a random start, then the
# design-review cases of the top-level fragment
COV_TESTS = smoke random_1 random_2 random_3 random_fp random_mem random_diverge traps barrier apb \
             reset random_init_a random_init_b throughput $(REVIEW_TESTS) $(CORNER_TESTS) \
             $(TARGET_TESTS) $(SCHED_TESTS) $(LOAD_TESTS) $(MEM_PATH_TESTS) $(FAULT_TESTS) \
             $(MEET_TESTS) $(RELEASE_TESTS) $(ISA_TESTS) $(SHARE_TESTS) $(RECLAIM_TESTS)
COV_ARGS_smoke := +verilator+seed+1 +TEST=smoke
COV_ARGS_random_1 := +verilator+seed+1 +TEST=random
COV_ARGS_random_2 := +verilator+seed+2 +TEST=random +WARPS=16
COV_ARGS_random_3 := +verilator+seed+3 +TEST=random +BODY=80
COV_ARGS_random_fp := +verilator+seed+4 +TEST=random +W_INT=10 +W_FP=50 +W_MEM=10 +W_CONST=30 +BODY=60
COV_ARGS_random_mem := +verilator+seed+5 +TEST=random +LAT_MIN=1 +LAT_MAX=400 +MEM_STALL=40 +W_MEM=40 \
                       +REJECTS=5 +REGION_BLOCKS=6 +DONE_STALL=60
COV_ARGS_random_diverge := +verilator+seed+6 +TEST=random +DIVERGE=3
COV_ARGS_traps := +verilator+seed+7 +TEST=traps
COV_ARGS_barrier := +verilator+seed+10 +TEST=barrier
COV_ARGS_apb := +verilator+seed+11 +TEST=apb
COV_ARGS_reset := +verilator+seed+8 +TEST=reset
COV_ARGS_random_init_a := +verilator+seed+7 +verilator+rand+reset+2 +TEST=random
COV_ARGS_random_init_b := +verilator+seed+9 +verilator+rand+reset+2 +TEST=random
COV_ARGS_throughput := +verilator+seed+1 +TEST=throughput
COV_ARGS_scrub_loss := +verilator+seed+1 +TEST=scrub_loss
COV_ARGS_scrub_visit := +verilator+seed+31 +TEST=scrub_visit
COV_ARGS_scrub_visit_spaced := +verilator+seed+31 +TEST=scrub_visit_spaced +INJECT_GAP=16
COV_ARGS_throughput_packed := +verilator+seed+1 +TEST=throughput_packed
COV_ARGS_isa_edges := +verilator+seed+101 +TEST=isa_edges
COV_ARGS_isa_rm_unused := +verilator+seed+101 +TEST=isa_rm_unused
COV_ARGS_isa_mem_error_split := +verilator+seed+101 +TEST=isa_mem_error_split
COV_ARGS_isa_open_branch := +verilator+seed+101 +TEST=isa_open_branch
$(foreach t,$(SHARE_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+131 +TEST=$(t)))
$(foreach t,$(RECLAIM_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+141 +TEST=$(t)))

# The deep random seeds of CI run in the simulator only. Coverage runs two seeds of the same test with
# fewer retires, to keep the coverage run short
COV_RANDOM_TESTS := deep_random_cov1 deep_random_cov2
COV_TESTS += $(COV_RANDOM_TESTS)

# Two-sub-core tests, without their deep random seeds, which the two seeds above stand for
COV_TESTS += $(filter-out $(SUBCORE_RANDOM_TESTS),$(SUBCORE_TESTS)) $(SUBCORE_REVIEW_TESTS)
COV_ARGS_deep_random_cov1 := +verilator+seed+1 +TEST=deep_random +RETIRES=40000 +EVENTS=1 +CORE_RESET=1
COV_ARGS_deep_random_cov2 := +verilator+seed+2 +TEST=deep_random +RETIRES=40000 +EVENTS=1 +CORE_RESET=0

# Unit testbenches that add coverage for a short build (the register-file testbench does not)
COV_UNITS ?= div safety sched
COV_UNIT_TOP_div := tb_ksc_divergence
COV_UNIT_FILES_div = $(DIV_TB_FILES)
COV_UNIT_TOP_safety := tb_ksc_safety
COV_UNIT_FILES_safety = -f dv/unit/safety/tb_safety.f
COV_UNIT_TOP_sched := tb_ksc_scheduler
COV_UNIT_FILES_sched = $(SCHED_TB_FILES)
COV_UNIT_FLAGS := --cc --exe --main --timing --coverage-line --x-assign fast -Wno-fatal -Wno-lint \
  -Wno-style +incdir+rtl/include
COV_UNIT_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Design-review cases
COV_REVIEW_ARGS = +verilator+seed+21 +TEST=$(1)
COV_ARGS_OF = $(or $(COV_ARGS_$(1)),$(if $(filter $(1),$(REVIEW_TESTS)),$(call COV_REVIEW_ARGS,$(1))),$(if \
  $(filter $(1),$(CORNER_TESTS)),+verilator+seed+41 +TEST=$(1)),$(if \
  $(filter $(1),$(SCHED_TESTS)),+verilator+seed+51 +TEST=$(1)))

.PHONY: coverage coverage-build coverage-build-units coverage-run coverage-report

# Build the testbenches side by side, then run the tests from the builds. A run whose build failed fails
# by itself. The runs start only after the builds, so that they start in the order given.
coverage:
	@$(cov_check_tests)
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BUILD)/*.time $(COV_BUILD)/*.rc $(COV_BUILD)/*.dat
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(call SUB_JOBS,$(COV_JOBS)) \
	  coverage-build coverage-build-units
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(call SUB_JOBS,$(COV_JOBS)) \
	  -o coverage-build $(addprefix -o coverage-build-unit-,$(COV_UNITS)) coverage-run
	@cat $(COV_BUILD)/*.time 2>/dev/null | awk '{t += $$1 + $$2; n++} \
	  END {printf "== coverage: processor time %.0f s over %d builds and runs\n", t, n}'
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-report

# Fail when a top-level test has no coverage run
cov_check_tests = for test in $(filter-out $(RANDOM_TESTS) $(SUBCORE_RANDOM_TESTS),$(TOP_TESTS)); do \
  case " $(COV_TESTS) " in *" $$test "*) ;; *) echo "no coverage run for top-level test $$test"; exit 1;; esac; \
  done

# Build the testbench once with the cover points bound in. Remove the old program first, so that no run
# takes it after a failed build.
coverage-build:
	@echo "== coverage: Verilator build of the top-level testbench, log in $(COV_BUILD)/build.log"
	@$(cov_check_tests)
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BIN) $(COV_BUILD)/build.time; start=$$(date +%s); TIMEFORMAT="%U %S"; \
	{ time verilator $(COV_VERILATOR_FLAGS) -Mdir $(COV_OBJ) -f $(CORE_F) -f dv/tb/tb.f -f dv/coverage/cover.f \
	  dv/coverage/coverage.vlt > $(COV_BUILD)/build.log 2>&1; } 2>> $(COV_BUILD)/build.time \
	  || { tail -20 $(COV_BUILD)/build.log; exit 1; }; \
	echo "   C++ written in $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); TIMEFORMAT="%U %S"; \
	{ time $(MAKE) --no-print-directory -C $(COV_OBJ) -f Vksc_tb.mk $(COV_OPT) >> $(COV_BUILD)/build.log 2>&1; } \
	  2>> $(COV_BUILD)/build.time || { tail -20 $(COV_BUILD)/build.log; exit 1; }; \
	echo "   compiled in $$(( $$(date +%s) - start )) s"

# Build each unit testbench without the cover points, which count only at the top level
coverage-build-units: $(addprefix coverage-build-unit-,$(COV_UNITS))

$(addprefix coverage-build-unit-,$(COV_UNITS)): coverage-build-unit-%:
	@echo "== coverage: Verilator build of the $* unit testbench"
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BUILD)/unit-$*/V$(COV_UNIT_TOP_$*) $(COV_BUILD)/unit-$*.build.time; TIMEFORMAT="%U %S"; \
	{ time verilator $(COV_UNIT_FLAGS) --top-module $(COV_UNIT_TOP_$*) -Mdir $(COV_BUILD)/unit-$* \
	  dv/coverage/coverage.vlt $(COV_UNIT_FILES_$*) > $(COV_BUILD)/unit-$*.build.log 2>&1; } \
	  2>> $(COV_BUILD)/unit-$*.build.time || { tail -20 $(COV_BUILD)/unit-$*.build.log; exit 1; }
	@start=$$(date +%s); TIMEFORMAT="%U %S"; \
	{ time $(MAKE) --no-print-directory -C $(COV_BUILD)/unit-$* -f V$(COV_UNIT_TOP_$*).mk $(COV_UNIT_OPT) \
	  >> $(COV_BUILD)/unit-$*.build.log 2>&1; } 2>> $(COV_BUILD)/unit-$*.build.time \
	  || { tail -20 $(COV_BUILD)/unit-$*.build.log; exit 1; }; \
	echo "   compiled the $* unit testbench in $$(( $$(date +%s) - start )) s"

# Runs that took 80 s or more of processor time in a full coverage run, longest first
COV_LONG_TESTS := isolation_reclaim_mem isolation_bank_load review_sc_load_buffer inject_load fault_burst_all \
  sc_dist_reset sc_dist_full latent_enable isolation_onebank sc_budget_rollover

# Start the longest runs first, the deep random seeds among them
coverage-run: $(addprefix coverage-run-,$(COV_RANDOM_TESTS) $(filter $(COV_TESTS),$(COV_LONG_TESTS)) \
  $(filter-out $(COV_RANDOM_TESTS) $(COV_LONG_TESTS),$(COV_TESTS)) $(addprefix unit-,$(COV_UNITS)))

# Run one unit testbench
coverage-run-unit-%: coverage-build-unit-%
	@rm -f $(COV_BUILD)/unit-$*.dat $(COV_BUILD)/unit-$*.rc
	@start=$$(date +%s); TIMEFORMAT="%U %S"; \
	{ time $(COV_BUILD)/unit-$*/V$(COV_UNIT_TOP_$*) +verilator+seed+1 +verilator+coverage+file+$(COV_BUILD)/unit-$*.dat \
	  > $(COV_BUILD)/unit-$*.log 2>&1; } 2> $(COV_BUILD)/unit-$*.time; rc=$$?; echo $$rc > $(COV_BUILD)/unit-$*.rc; \
	echo "== coverage run unit-$*: exit $$rc, $$(( $$(date +%s) - start )) s, $$(grep -h ' PASSED$$' $(COV_BUILD)/unit-$*.log)"

# Run one test, keeping its exit code and coverage data
coverage-run-%: coverage-build
	@rm -f $(COV_BUILD)/$*.dat $(COV_BUILD)/$*.rc
	@if [ -z "$(call COV_ARGS_OF,$*)" ]; then echo "no coverage arguments for $*"; echo 1 > $(COV_BUILD)/$*.rc; exit 1; fi
	@start=$$(date +%s); TIMEFORMAT="%U %S"; \
	{ time $(COV_BIN) $(call COV_ARGS_OF,$*) +verilator+error+limit+1000 +verilator+coverage+file+$(COV_BUILD)/$*.dat \
	  > $(COV_BUILD)/$*.log 2>&1; } 2> $(COV_BUILD)/$*.time; rc=$$?; echo $$rc > $(COV_BUILD)/$*.rc; \
	echo "== coverage run $*: exit $$rc, $$(( $$(date +%s) - start )) s, $$(grep -h '^TEST ' $(COV_BUILD)/$*.log)"

# Merge, annotate and check against the targets
coverage-report:
	@python3 dv/coverage/report.py --build $(COV_BUILD) --tests "$(COV_TESTS) $(addprefix unit-,$(COV_UNITS))" \
	  --exclusions $(COV_EXCLUSIONS) --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) \
	  --known "$(COV_KNOWN_ISSUES)"
