# Design-review cases of the second sub-core (DR-19 to DR-24), and a draining launch handed off after placement
SUBCORE_REVIEW_TESTS := review_sc_drain_reuse review_sc_placement review_sc_cta_reuse review_sc_load_buffer \
                        review_sc_mem_tie review_sc_reject_kill review_sc_reject_halt \
                        review_sc_drain_orphan
TOP_TESTS += $(SUBCORE_REVIEW_TESTS)
$(foreach t,$(SUBCORE_REVIEW_TESTS),$(eval ARGS_$(t) := --seed 131 +TEST=$(t)))
$(foreach t,$(SUBCORE_REVIEW_TESTS),$(eval COV_ARGS_$(t) := +verilator+seed+131 +TEST=$(t)))
