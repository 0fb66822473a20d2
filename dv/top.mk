# Top-level tests of ksc_core

ifndef SIM_RUN
include tools/tools.mk
endif

CORE_F ?= rtl/ksc_core.f
TB_BUILD ?= $(or $(BUILD),build)/tb
TB_F := dv/tb/tb.f

# Sub-cores of the core under test. Every test runs with two, and a subset with one in its own folder
SUBCORES ?= 2
TB_DEFINES = +define+KSC_SUBCORES=$(SUBCORES)
TB_S1_BUILD ?= $(TB_BUILD)_s1
MODEL_F := dv/tests/model_selftest.f
TB_CORE_F := $(TB_BUILD)/core.f

# The testbench is compiled once per build folder, into its cache, and every test runs from that build
TB_CACHE_ARGS = $(call SIM_CACHE,$(1)/cache)

# Test name, then seed and plusargs
TOP_TESTS := smoke random_1 random_2 random_3 random_fp random_mem random_diverge traps barrier apb reset \
             random_init_a random_init_b throughput
REVIEW_TESTS := isolation isolation_equal isolation_fma isolation_samebank isolation_onebank \
                isolation_case1 isolation_saturate isolation_saturate_equal stale_reset latent_error \
                latent_enable done_stall drain_cta inject war_readless kill_collector kill_memory kill_fetch dead_row \
                barrier_trap
TARGET_TESTS := scrub_loss scrub_visit scrub_visit_spaced throughput_packed
CORNER_TESTS := nest16 exit32 budget_rollover kill_holding cover_corners
TOP_TESTS += $(REVIEW_TESTS) $(TARGET_TESTS) $(CORNER_TESTS)
ARGS_smoke := --seed 1 +TEST=smoke
ARGS_random_1 := --seed 1 +TEST=random
ARGS_random_2 := --seed 2 +TEST=random +WARPS=16
ARGS_random_3 := --seed 3 +TEST=random +BODY=80
ARGS_random_fp := --seed 4 +TEST=random +W_INT=10 +W_FP=50 +W_MEM=10 +W_CONST=30 +BODY=60
ARGS_random_mem := --seed 5 +TEST=random +LAT_MIN=1 +LAT_MAX=400 +MEM_STALL=40 +W_MEM=40 \
                   +REJECTS=5 +REGION_BLOCKS=6 +DONE_STALL=60
ARGS_random_diverge := --seed 6 +TEST=random +DIVERGE=3
ARGS_traps := --seed 7 +TEST=traps
ARGS_barrier := --seed 10 +TEST=barrier
ARGS_apb := --seed 11 +TEST=apb
ARGS_reset := --seed 8 +TEST=reset
ARGS_random_init_a := --seed 7 $(call SIM_RANDOM_STATE,7,ksc_core) +TEST=random
ARGS_random_init_b := --seed 9 $(call SIM_RANDOM_STATE,9,ksc_core) +TEST=random
ARGS_throughput := --seed 1 +TEST=throughput

# Design-review cases
$(foreach t,$(REVIEW_TESTS),$(eval ARGS_$(t) := --seed 21 +TEST=$(t)))

# Corner cases of the requirements
$(foreach t,$(CORNER_TESTS),$(eval ARGS_$(t) := --seed 41 +TEST=$(t)))

# Target measurements
ARGS_scrub_loss := --seed 1 +TEST=scrub_loss
ARGS_scrub_visit := --seed 31 +TEST=scrub_visit
ARGS_scrub_visit_spaced := --seed 31 +TEST=scrub_visit_spaced +INJECT_GAP=16
ARGS_throughput_packed := --seed 1 +TEST=throughput_packed

# Scheduler window, isolation, reclaim, watchdog and memory-rate tests
SCHED_TESTS := isolation_control isolation_control_equal isolation_mixed reclaim watchdog_starve \
               watchdog_progress mem_rate
TOP_TESTS += $(SCHED_TESTS)
$(foreach t,$(SCHED_TESTS),$(eval ARGS_$(t) := --seed 51 +TEST=$(t)))

# Injection latency under bank load and the starvation watchdog at a limit of 64
LOAD_TESTS := inject_load watchdog_starve_64
TOP_TESTS += $(LOAD_TESTS)
$(foreach t,$(LOAD_TESTS),$(eval ARGS_$(t) := --seed 61 +TEST=$(t)))
$(foreach t,$(LOAD_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+61 +TEST=$(t)))

# Deep random tests: the CI seeds, and more seeds outside CI with `make regress SEEDS=N` (from SEED_FIRST,
# or SEED_LIST).
# CI checks 40,000 retires a seed, because 40 seeds of 75,000 took 14 of CI's 30 minutes on two cores
RANDOM_CI_SEEDS ?= $(shell seq 1 40)
RANDOM_CI_RETIRES ?= 40000
RANDOM_RETIRES ?= 100000
RANDOM_ARGS = --seed $(1) +TEST=deep_random +RETIRES=$(2) \
              +EVENTS=$(if $(filter 0,$(shell echo $$(($(1) % 5)))),0,1) +CORE_RESET=$(shell echo $$(($(1) % 2)))
RANDOM_TESTS := $(addprefix deep_random_,$(RANDOM_CI_SEEDS))
TOP_TESTS += $(RANDOM_TESTS)

$(foreach s,$(RANDOM_CI_SEEDS),$(eval ARGS_deep_random_$(s) = $(call RANDOM_ARGS,$(s),$(RANDOM_CI_RETIRES))))

# Memory path tests: issue rate, queue places, kills with queued instructions, reclaim and bank-load isolation
MEM_PATH_TESTS := mem_issue_rate mem_credit_b2b kill_queued isolation_reclaim_mem isolation_bank_load
TOP_TESTS += $(MEM_PATH_TESTS)
$(foreach t,$(MEM_PATH_TESTS),$(eval ARGS_$(t) := --seed 61 +TEST=$(t)))
$(foreach t,$(MEM_PATH_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+61 +TEST=$(t)))

# Fault containment: back-to-back injections into several partitions, each written last in turn
FAULT_TESTS := fault_burst fault_burst_swap fault_burst_rf fault_burst_pops fault_burst_all
TOP_TESTS += $(FAULT_TESTS)
$(foreach t,$(FAULT_TESTS),$(eval ARGS_$(t) := --seed 71 +TEST=$(t)))
$(foreach t,$(FAULT_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+71 +TEST=$(t)))

# An execution fault meets a report only by chance. Seeds 77, 79 and 80 met none in the cycle of a report
# in 60 rounds once a collector minimum reserved units only for a partition with work (seed 77 in both
# simulators), and seed 78 did within 18 in both
ARGS_fault_burst_pops := --seed 78 +TEST=fault_burst_pops
COV_ARGS_fault_burst_pops := +verilator+seed+78 +TEST=fault_burst_pops

# Requests that meet on one address or resource
MEET_TESTS := meet_store_word meet_store_load meet_part_line meet_done_order meet_slot_relaunch \
              meet_inject_pair meet_kill_response meet_scrub_write
TOP_TESTS += $(MEET_TESTS)
$(foreach t,$(MEET_TESTS),$(eval ARGS_$(t) := --seed 81 +TEST=$(t)))
$(foreach t,$(MEET_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+81 +TEST=$(t)))
# Verilator's stimulus from seed 81 reaches only two of the three relaunches behind a held completion
# that meet_slot_relaunch requires with two sub-cores, and seed 82 reaches them
COV_ARGS_meet_slot_relaunch := +verilator+seed+82 +TEST=meet_slot_relaunch

# Each reset alone and a kill, with an access on every port in the first cycle after, and the register map
RELEASE_TESTS := release_reset release_kill release_apb
TOP_TESTS += $(RELEASE_TESTS)
$(foreach t,$(RELEASE_TESTS),$(eval ARGS_$(t) := --seed 91 +TEST=$(t)))
$(foreach t,$(RELEASE_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+91 +TEST=$(t)))

# Every instruction on edge operands, traps and divergence rules, checked against the instruction set
ISA_TESTS := isa_edges isa_rm_unused isa_mem_error_split isa_open_branch
TOP_TESTS += $(ISA_TESTS)
$(foreach t,$(ISA_TESTS),$(eval ARGS_$(t) := --seed 101 +TEST=$(t)))

# Slack reclaim beside partitions in budget, a collector minimum of 0 beside idle partitions, and the
# trap cause of an instruction that read a double-bit error
SHARE_TESTS := reclaim_keep reclaim_keep_off isolation_reclaim cu_min_idle cu_min_idle_after fault_cause
TOP_TESTS += $(SHARE_TESTS)
$(foreach t,$(SHARE_TESTS),$(eval ARGS_$(t) := --seed 131 +TEST=$(t)))
# Seed 1 gives partitions 1 to 3 the levels 3, 1 and 1, all above partition 0
ARGS_isolation_reclaim := --seed 1 +TEST=isolation_reclaim

# Slack reclaim that must leave an in-budget partition's retire trace unchanged, each run twice from a
# core reset with partition 1's slack reclaim clear and then set, and the trap cause of a store that
# read a double-bit error while its partition was flushed
RECLAIM_TESTS := reclaim_exact_ffma reclaim_exact_iadd reclaim_exact_fadd reclaim_exact_mix reclaim_exact_ldg \
                 reclaim_kill_exact fault_cause_store
TOP_TESTS += $(RECLAIM_TESTS)
$(foreach t,$(RECLAIM_TESTS),$(eval ARGS_$(t) := --seed 141 +TEST=$(t)))

# With one sub-core reclaim_exact_ffma also runs from three more seeds. The seed picks only the I-cache
# latency, which then holds for both runs, and seeds 141, 142, 143 and 146 give 7, 9, 4 and 11 cycles
RECLAIM_SEED_TESTS := reclaim_exact_ffma_142 reclaim_exact_ffma_143 reclaim_exact_ffma_146
$(foreach t,$(RECLAIM_SEED_TESTS),$(eval ARGS_$(t) := --seed $(lastword $(subst _, ,$(t))) +TEST=reclaim_exact_ffma))

# Two-sub-core tests
include dv/tests/subcore.mk
include dv/tests/subcore_review.mk

# Tests that also run with one sub-core, as test-top-s1-<name>, with the arguments of their two-sub-core run
S1_TESTS := smoke isolation throughput reset deep_random_1 reclaim_keep reclaim_keep_off
S1_TESTS += reclaim_exact_ffma $(RECLAIM_SEED_TESTS) reclaim_kill_exact

# Print the worst latency of every injected partition from the logs of the last run
.PHONY: fault-latency
fault-latency:
	@grep -h "^FAULT_LATENCY_WORST" $(addprefix $(TB_BUILD)/,$(addsuffix .log,$(FAULT_TESTS)))


# Run the isolation tests and deep random seed 1 on a copy of the tree with a budget overrun of one
# issue, which every run must catch (a deliberate test bug, not run in CI)
.PHONY: overrun
overrun:
	dv/overrun/run.sh

SEEDS ?= 100
SEED_FIRST ?= 1
SEED_LIST ?= $(shell seq $(SEED_FIRST) $$(($(SEED_FIRST) + $(SEEDS) - 1)))
REGRESS_JOBS ?= $(or $(JOBS),2)
REGRESS_BUILD ?= $(or $(BUILD),build)/regress

# Plusargs for every regression seed, placed ahead of the seed's own so they take precedence
REGRESS_ARGS ?=

.PHONY: regress
regress:
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(call SUB_JOBS,$(REGRESS_JOBS)) \
	  $(addprefix regress-seed-,$(SEED_LIST))
	@echo "== regression results"
	@fail=0; for s in $(SEED_LIST); do \
	  log=$(REGRESS_BUILD)/deep_random_$$s.log; \
	  if [ "$$(cat $(REGRESS_BUILD)/deep_random_$$s.rc 2>/dev/null)" = 0 ] && grep -q "^TEST .* PASSED" $$log; then \
	    echo "  PASS seed $$s"; else echo "  FAIL seed $$s (see $$log)"; fail=1; fi; \
	done; \
	for s in $(SEED_LIST); do sed -n "s/^RANDOM deep_random /seed=$$s /p" $(REGRESS_BUILD)/deep_random_$$s.log; \
	done > $(REGRESS_BUILD)/totals.txt; \
	echo "  totals per seed in $(REGRESS_BUILD)/totals.txt"; \
	cat $(addprefix $(REGRESS_BUILD)/deep_random_,$(addsuffix .time,$(SEED_LIST))) 2>/dev/null | \
	  awk '{t += $$1 + $$2; n++} END {if (n) printf "  processor time %.0f s for %d seeds, %.1f s a seed\n", t, n, t / n}'; \
	exit $$fail

# Give the wall time and the processor time (user and system) of each seed
regress-seed-%: regress-image
	@start=$$(date +%s); TIMEFORMAT="%U %S"; $(own_cpu) \
	{ time $(on_own_cpu) $(SIM_RUN) $(SIM_FLAGS) $(call TB_CACHE_ARGS,$(REGRESS_BUILD)) $(TB_DEFINES) \
	  -f $(TB_CORE_F) -f $(TB_F) --top ksc_tb \
	  $(REGRESS_ARGS) $(call RANDOM_ARGS,$*,$(RANDOM_RETIRES)) > $(REGRESS_BUILD)/deep_random_$*.log 2>&1; } 2> $(REGRESS_BUILD)/deep_random_$*.time; \
	  rc=$$?; echo $$rc > $(REGRESS_BUILD)/deep_random_$*.rc; \
	  echo "== seed $*: exit $$rc, $$(( $$(date +%s) - start )) s wall, $$(awk '{printf "%.0f", $$1 + $$2}' \
	    $(REGRESS_BUILD)/deep_random_$*.time) s processor"; \
	  grep -h "^TEST \|^RANDOM" $(REGRESS_BUILD)/deep_random_$*.log

TOP_JOBS ?= $(or $(JOBS),2)

# Tests that took 80 s or more of processor time in a full run, longest first
TOP_LONG_TESTS := fault_burst_pops review_sc_drain_reuse isolation_bank_load review_sc_load_buffer \
  isolation_reclaim_mem review_sc_cta_reuse sc_dist_reset inject_load fault_burst_all fault_burst_rf \
  review_sc_mem_tie fault_burst_swap

# Start the longest runs first, so no long run is left alone at the end
TOP_ORDER = $(SUBCORE_RANDOM_TESTS) $(filter $(TOP_TESTS),$(TOP_LONG_TESTS)) $(RANDOM_TESTS) s1-deep_random_1 \
  $(filter-out $(RANDOM_TESTS) $(SUBCORE_RANDOM_TESTS) $(TOP_LONG_TESTS),$(TOP_TESTS)) \
  $(addprefix s1-,$(filter-out deep_random_1,$(S1_TESTS)))

# Known issues, reported on every run without failing it
TOP_KNOWN_ISSUES ?=

.PHONY: test-top test-model test-fp-model tb-verilator $(addprefix test-top-,$(TOP_TESTS)) \
  $(addprefix test-top-s1-,$(S1_TESTS)) tb-image tb-image-s1 regress-image FORCE

# Compile, then run every test, then pass only if each exited 0 and printed its pass line. The tests start
# only once both builds are there, because a parallel make that meets a test still waiting for its build
# goes on to the next test, and would start the tests out of order.
test-top:
	@rm -f $(addprefix $(TB_BUILD)/,$(addsuffix .rc,test-fp-model test-model $(TOP_TESTS))) \
	  $(addprefix $(TB_S1_BUILD)/,$(addsuffix .rc,$(S1_TESTS)))
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(call SUB_JOBS,$(TOP_JOBS)) tb-image tb-image-s1
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(call SUB_JOBS,$(TOP_JOBS)) \
	  -o tb-image -o tb-image-s1 $(addprefix test-top-,$(TOP_ORDER)) test-fp-model test-model
	@echo "== top-level results"
	@fail=0; for t in test-fp-model test-model $(TOP_TESTS) $(addprefix s1-,$(S1_TESTS)); do \
	  case $$t in s1-*) dir=$(TB_S1_BUILD); log=$${t#s1-};; *) dir=$(TB_BUILD); log=$$t;; esac; \
	  known=0; for k in $(TOP_KNOWN_ISSUES); do [ "$$k" = "$$t" ] && known=1; done; \
	  if [ "$$(cat $$dir/$$log.rc 2>/dev/null)" = 0 ] && grep -q "^TEST .* PASSED" $$dir/$$log.log; then \
	    if [ $$known = 1 ]; then echo "  PASS $$t (listed as a known issue, which no longer shows)"; \
	    else echo "  PASS $$t"; fi; \
	  elif [ $$known = 1 ]; then echo "  FAIL $$t (known issue, see $$dir/$$log.log)"; \
	  else echo "  FAIL $$t (see $$dir/$$log.log)"; fail=1; fi; \
	done; \
	grep -h "^THROUGHPUT" $(TB_BUILD)/throughput.log $(TB_S1_BUILD)/throughput.log 2>/dev/null || echo "  THROUGHPUT not measured"; \
	grep -h "^THROUGHPUT_PACKED" $(TB_BUILD)/throughput_packed.log 2>/dev/null || echo "  THROUGHPUT_PACKED not measured"; \
	grep -h "^ISOLATION" $(TB_BUILD)/isolation*.log $(TB_S1_BUILD)/isolation.log 2>/dev/null || echo "  ISOLATION not measured"; \
	grep -h "^SCRUB" $(TB_BUILD)/scrub_*.log 2>/dev/null || echo "  SCRUB not measured"; \
	grep -h "^MEM_RATE\|^RECLAIM" $(TB_BUILD)/mem_rate.log $(TB_BUILD)/reclaim.log 2>/dev/null || echo "  MEM_RATE not measured"; \
	depths=$$(for t in $(RANDOM_TESTS); do sed -n 's/^RANDOM deep_random .* depth=\([0-9]*\) .*/\1/p' $(TB_BUILD)/$$t.log 2>/dev/null; done); \
	retired=$$(for t in $(RANDOM_TESTS); do sed -n 's/^RANDOM deep_random retires=\([0-9]*\) .*/\1/p' $(TB_BUILD)/$$t.log 2>/dev/null; done | awk '{n += $$1} END {print n + 0}'); \
	seen=$$(echo "$$depths" | grep -c .); deepest=$$(echo "$$depths" | sort -n | tail -1); \
	stops=$$(for t in $(RANDOM_TESTS); do sed -n 's/^RANDOM deep_random .* stops_mem=\([0-9]*\) .*/\1/p' $(TB_BUILD)/$$t.log 2>/dev/null; done | awk '{n += $$1} END {print n + 0}'); \
	echo "RANDOM_SEEDS seeds=$$seen of $(words $(RANDOM_TESTS)) retires=$$retired deepest_stack=$$deepest stops_with_memory=$$stops"; \
	cat $(addprefix $(TB_BUILD)/,$(addsuffix .time,$(TOP_TESTS))) $(addprefix $(TB_S1_BUILD)/,$(addsuffix .time,$(S1_TESTS))) \
	  2>/dev/null | awk '{t += $$1 + $$2; n++} \
	  END {printf "  processor time of the simulator %.0f s over %d tests", t, n}'; \
	cat $(TB_BUILD)/compile.time $(TB_S1_BUILD)/compile.time 2>/dev/null | \
	  awk '{t += $$1 + $$2; n++} END {if (n) printf ", and %.0f s for %d compiles", t, n; print ""}'; \
	if [ "$$seen" != "$(words $(RANDOM_TESTS))" ] || [ "$$deepest" != 16 ] || [ "$$stops" = 0 ]; then \
	  echo "  FAIL deep random seeds: a seed printed no totals, or no seed reached a stack of 16 or met memory instructions at a kill or halt"; fail=1; fi; \
	exit $$fail

# Hold a lock on one processor of those this make may use, the first that no other test holds, and
# run the command that follows on it alone. The simulator adds helper threads to each run, which on a
# full machine take processors from other runs: two deep random seeds on two processors took 130 s
# side by side and 99 s with one processor each. With every processor held, the run is left free.
CPU_LOCKS ?= $(or $(TMPDIR),/tmp)/ksc-cpu-locks
own_cpu = mkdir -p $(CPU_LOCKS); cpu=; \
  for c in $$($(or $(PYTHON),python3) -c 'import os; print(*sorted(os.sched_getaffinity(0)))'); do \
    exec 9> $(CPU_LOCKS)/$$c; if flock -n 9; then cpu=$$c; break; fi; \
  done;
on_own_cpu = $${cpu:+taskset -c $$cpu}

# Compile the testbench into a folder's cache by a run of the smoke test, once for all tests that run
# from that folder. A failed run leaves each test to compile and report for itself. The run takes a
# processor of its own like the tests, because the simulator keeps the build of a run on one processor
# apart from that of a run on several.
# Arguments: folder, defines
compile_tb = @mkdir -p $(1); \
  echo "== compiling the top-level testbench with $(2) for the tests in $(1)"; \
  rm -rf $(1)/cache $(1)/compile.time; start=$$(date +%s); TIMEFORMAT="%U %S"; $(own_cpu) \
  { time $(on_own_cpu) $(SIM_RUN) $(SIM_FLAGS) $(call TB_CACHE_ARGS,$(1)) $(2) -f $(TB_CORE_F) -f $(TB_F) \
    --top ksc_tb \
    $(ARGS_smoke) > $(1)/compile.log 2>&1; } 2> $(1)/compile.time; rc=$$?; \
  echo "   compiled in $$(( $$(date +%s) - start )) s, run exit $$rc (log $(1)/compile.log)"

tb-image: $(TB_CORE_F)
	$(call compile_tb,$(TB_BUILD),$(TB_DEFINES))

tb-image-s1: $(TB_CORE_F)
	$(call compile_tb,$(TB_S1_BUILD),+define+KSC_SUBCORES=1)

regress-image: $(TB_CORE_F)
	$(call compile_tb,$(REGRESS_BUILD),$(TB_DEFINES))

# Use the core file list, or every RTL source until it exists
$(TB_CORE_F): FORCE
	@mkdir -p $(TB_BUILD)
	@if [ -f $(CORE_F) ]; then cp $(CORE_F) $@.new; else \
	  { echo "+incdir+rtl/include"; echo rtl/pkg/ksc_isa_pkg.sv; echo rtl/pkg/ksc_pkg.sv; \
	    ls rtl/*/*.sv | grep -v '^rtl/pkg/'; } > $@.new; fi
	@cmp -s $@.new $@ || mv $@.new $@; rm -f $@.new

include dv/model/model.mk

test-model:
	@echo "== model self-test"
	@mkdir -p $(TB_BUILD)
	@$(SIM_RUN) $(SIM_FLAGS) -f $(MODEL_F) --top ksc_model_selftest --seed 1 \
	  > $(TB_BUILD)/test-model.log 2>&1; rc=$$?; echo $$rc > $(TB_BUILD)/test-model.rc; \
	  grep -h "^TEST " $(TB_BUILD)/test-model.log || echo "TEST model did not finish (see $(TB_BUILD)/test-model.log)"; \
	  exit $$rc

$(addprefix test-top-,$(TOP_TESTS)): test-top-%: tb-image
	@echo "== top-level test $*"
	@rm -f $(TB_BUILD)/$*.time; TIMEFORMAT="%U %S"; $(own_cpu) \
	{ time $(on_own_cpu) $(SIM_RUN) $(SIM_FLAGS) $(call TB_CACHE_ARGS,$(TB_BUILD)) $(TB_DEFINES) \
	  -f $(TB_CORE_F) -f $(TB_F) --top ksc_tb $(ARGS_$*) > $(TB_BUILD)/$*.log 2>&1; } 2> $(TB_BUILD)/$*.time; rc=$$?; echo $$rc > $(TB_BUILD)/$*.rc; \
	  grep -h "^TEST \|^THROUGHPUT\|^ISOLATION\|^SCRUB\|^MEM_RATE\|^RECLAIM\|^FAULT_LATENCY_WORST\|^CU_MIN\|^FAULT_CAUSE" $(TB_BUILD)/$*.log; exit $$rc

# One sub-core: the same test and arguments, logs in the folder of one sub-core
$(addprefix test-top-s1-,$(S1_TESTS)): test-top-s1-%: tb-image-s1
	@echo "== top-level test $* with one sub-core"
	@mkdir -p $(TB_S1_BUILD); rm -f $(TB_S1_BUILD)/$*.time; TIMEFORMAT="%U %S"; $(own_cpu) \
	{ time $(on_own_cpu) $(SIM_RUN) $(SIM_FLAGS) $(call TB_CACHE_ARGS,$(TB_S1_BUILD)) +define+KSC_SUBCORES=1 \
	  -f $(TB_CORE_F) -f $(TB_F) --top ksc_tb $(ARGS_$*) > $(TB_S1_BUILD)/$*.log 2>&1; } 2> $(TB_S1_BUILD)/$*.time; rc=$$?; \
	  echo $$rc > $(TB_S1_BUILD)/$*.rc; \
	  grep -h "^TEST \|^THROUGHPUT\|^ISOLATION\|^RECLAIM" $(TB_S1_BUILD)/$*.log; exit $$rc

# Build the same testbench in Verilator, for line and branch coverage runs
VERILATOR_TB_FLAGS ?=
VERILATOR_TB_DIR := $(TB_BUILD)/verilator

tb-verilator: $(TB_CORE_F)
	@echo "== Verilator build of the top-level testbench"
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --top-module ksc_tb \
	  -Mdir $(VERILATOR_TB_DIR) -f $(TB_CORE_F) -f $(TB_F) -CFLAGS -O2 \
	  $(VERILATOR_TB_FLAGS) -j 2 > $(TB_BUILD)/tb-verilator.log 2>&1
	@echo "   run: $(VERILATOR_TB_DIR)/Vksc_tb +TEST=<name> +verilator+seed+<n>"

