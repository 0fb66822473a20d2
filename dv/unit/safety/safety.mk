# Safety manager unit test


SAFETY_SEED ?= 1
SAFETY_SUBCORES := 1 2

.PHONY: test-safety

# Run the register map and partition state testbench in the simulator, once per sub-core count
test-safety:
	@mkdir -p $(BUILD)/safety
	@set -e; for subcores in $(SAFETY_SUBCORES); do \
	  echo "test-safety: register map, refusals, states, fault reporting, SubCores=$$subcores"; \
	  $(SIM_RUN) $(SIM_FLAGS) -f dv/unit/safety/tb_safety.f --top tb_ksc_safety \
	    -G SubCores=$$subcores --seed $(SAFETY_SEED); \
	done
