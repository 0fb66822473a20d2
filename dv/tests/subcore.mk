# Two-sub-core tests

# Corner cases in both sub-cores at once
SUBCORE_CORNER_TESTS := sc_nest16 sc_exit32 sc_budget_rollover sc_kill_holding sc_dead_row
$(foreach t,$(SUBCORE_CORNER_TESTS),$(eval ARGS_$(t) := --seed 41 +TEST=$(t)))
$(foreach t,$(SUBCORE_CORNER_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+41 +TEST=$(t)))
# The stimulus from seed 41, with the packed and dot-product opcodes in the flooding kernels, has no memory
# instruction of one sub-core in flight at the first kill in either simulator, so both run seed 42
ARGS_sc_kill_holding := --seed 42 +TEST=sc_kill_holding
COV_ARGS_sc_kill_holding := +verilator+seed+42 +TEST=sc_kill_holding

# Launch distribution: full sub-cores, rejections, CTAs that follow their first warp, kills and a reset
SUBCORE_DIST_TESTS := sc_dist_full sc_dist_queue sc_dist_reject sc_dist_follow sc_dist_kill_full sc_dist_reset
$(foreach t,$(SUBCORE_DIST_TESTS),$(eval ARGS_$(t) := --seed 121 +TEST=$(t)))
$(foreach t,$(SUBCORE_DIST_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+121 +TEST=$(t)))

# Targets in each sub-core: isolation, throughput, memory rate, scrubbing and injection latency
SUBCORE_TARGET_TESTS := sc_isolation sc_isolation_equal sc_throughput sc_scrub_loss sc_mem_rate sc_scrub_visit \
                        sc_inject
ARGS_sc_isolation := --seed 21 +TEST=sc_isolation
ARGS_sc_isolation_equal := --seed 21 +TEST=sc_isolation_equal
ARGS_sc_throughput := --seed 1 +TEST=sc_throughput
ARGS_sc_scrub_loss := --seed 1 +TEST=sc_scrub_loss
ARGS_sc_mem_rate := --seed 61 +TEST=sc_mem_rate
ARGS_sc_scrub_visit := --seed 31 +TEST=sc_scrub_visit
ARGS_sc_inject := --seed 71 +TEST=sc_inject
$(foreach t,$(SUBCORE_TARGET_TESTS),$(eval COV_ARGS_$(t) := $(subst --seed ,+verilator+seed+,$(ARGS_$(t)))))

# Deep random with a share of the retires required of each sub-core, on seeds of its own
SUBCORE_RANDOM_SEEDS ?= 501 502 503 504
SUBCORE_RANDOM_TESTS := $(addprefix sc_deep_random_,$(SUBCORE_RANDOM_SEEDS))
SUBCORE_RANDOM_ARGS = --seed $(1) +TEST=sc_deep_random +RETIRES=$(RANDOM_CI_RETIRES) +EVENTS=1 \
                      +CORE_RESET=$(shell echo $$(($(1) % 2)))
$(foreach s,$(SUBCORE_RANDOM_SEEDS),$(eval ARGS_sc_deep_random_$(s) = $(call SUBCORE_RANDOM_ARGS,$(s))))
$(foreach s,$(SUBCORE_RANDOM_SEEDS),$(eval COV_ARGS_sc_deep_random_$(s) = \
  $(subst --seed ,+verilator+seed+,$(call SUBCORE_RANDOM_ARGS,$(s)))))

SUBCORE_TESTS := $(SUBCORE_CORNER_TESTS) $(SUBCORE_DIST_TESTS) $(SUBCORE_TARGET_TESTS) $(SUBCORE_RANDOM_TESTS)
TOP_TESTS += $(SUBCORE_TESTS)
