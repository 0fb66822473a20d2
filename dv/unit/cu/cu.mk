# Collector unit tests


CU_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_age_matrix.sv \
               $(shell cat rtl/cu/cu.f) dv/unit/cu/tb_ksc_collector.sv
CU_RECLAIM_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_age_matrix.sv \
                       $(shell cat rtl/cu/cu.f) dv/unit/cu/tb_ksc_cu_reclaim.sv

# Seed, then plusargs: the reclaiming partition, a fixed writeback delay (0 draws 8 to 16 cycles),
# the percentage of cycles with an in-budget issue and of blocked bank reads
CU_RECLAIM_RUNS := 1:+reclaim_part=3:+fixed_delay=0:+issue_percent=70:+block_percent=20 \
                   2:+reclaim_part=1:+fixed_delay=9:+issue_percent=60:+block_percent=10 \
                   3:+reclaim_part=0:+fixed_delay=0:+issue_percent=85:+block_percent=30 \
                   4:+reclaim_part=2:+fixed_delay=12:+issue_percent=50:+block_percent=0 \
                   5:+reclaim_part=1:+fixed_delay=0:+issue_percent=75:+block_percent=15

.PHONY: test-cu test-cu-reclaim
test-cu: test-cu-reclaim
	mkdir -p $(BUILD)/cu
	cd $(BUILD)/cu && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(CU_TB_FILES)) --top tb_ksc_collector --seed 1
	cd $(BUILD)/cu && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(CU_TB_FILES)) --top tb_ksc_collector --seed 2
	cd $(BUILD)/cu && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(CU_TB_FILES)) --top tb_ksc_collector --seed 3

test-cu-reclaim:
	@echo "test-cu-reclaim: collector with and without reclaimed issues, in lockstep and through flushes"
	mkdir -p $(BUILD)/cu-reclaim
	@failed=0; for run in $(CU_RECLAIM_RUNS); do \
	  seed=$${run%%:*}; args=$$(echo $${run#*:} | tr ':' ' '); \
	  echo "test-cu-reclaim: seed $$seed $$args"; \
	  (cd $(BUILD)/cu-reclaim && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	    $(addprefix $(CURDIR)/,$(CU_RECLAIM_TB_FILES)) --top tb_ksc_cu_reclaim --seed $$seed $$args) || failed=1; \
	done; exit $$failed
