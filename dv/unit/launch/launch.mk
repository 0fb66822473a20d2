# Launch distributor and completion merge unit test

LAUNCH_BUILD ?= $(BUILD)/launch
LAUNCH_SEEDS ?= 1 2 3
LAUNCH_COUNT ?= 6000
LAUNCH_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_fifo.sv \
                   rtl/common/ksc_rr_arb.sv $(shell cat rtl/launch/launch.f) \
                   dv/unit/launch/tb_ksc_launch.sv

.PHONY: test-launch

# Run the placement, kill, drain, merge and random testbench once per seed
test-launch:
	@echo "test-launch: placement, followers, kill and halt, drain, merge, random launches"
	mkdir -p $(LAUNCH_BUILD)
	@set -e; for seed in $(LAUNCH_SEEDS); do \
	  echo "test-launch: seed $$seed"; \
	  cd $(abspath $(LAUNCH_BUILD)) && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	    $(addprefix $(CURDIR)/,$(LAUNCH_TB_FILES)) --top tb_ksc_launch --seed $$seed \
	    +launches=$(LAUNCH_COUNT); \
	done
