# Safety manager unit test


SAFETY_SEED ?= 1

.PHONY: test-safety

# Run the register map and partition state testbench in the simulator
test-safety:
	@mkdir -p build/safety
	@echo "test-safety: register map, refusals, states, fault reporting"
	$(SIM_RUN) $(SIM_FLAGS) -f dv/unit/safety/tb_safety.f --top tb_ksc_safety --seed $(SAFETY_SEED)
