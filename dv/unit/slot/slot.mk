# Slot manager unit test


SLOT_SEED ?= 1

.PHONY: test-slot

# Run the launch, completion, clear, barrier, drain and kill testbench in the simulator
test-slot:
	@mkdir -p $(BUILD)/slot
	@echo "test-slot: launches, completions, clears, barriers, drain, kill and halt"
	$(SIM_RUN) $(SIM_FLAGS) -f dv/unit/slot/tb_slot.f --top tb_ksc_slot_manager --seed $(SLOT_SEED)
