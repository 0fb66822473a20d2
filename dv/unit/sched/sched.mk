# Scheduler unit test


SCHED_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv $(shell cat rtl/common/common.f) \
                  $(shell cat rtl/sched/sched.f) dv/unit/sched/tb_ksc_scheduler.sv

.PHONY: test-sched
test-sched:
	@echo "test-sched: scheduler unit testbench"
	mkdir -p $(BUILD)/sched
	cd $(BUILD)/sched && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(SCHED_TB_FILES)) --top tb_ksc_scheduler --seed 1
