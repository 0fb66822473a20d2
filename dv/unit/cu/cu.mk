# Collector unit test


CU_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_age_matrix.sv \
               $(shell cat rtl/cu/cu.f) dv/unit/cu/tb_ksc_collector.sv

.PHONY: test-cu
test-cu:
	mkdir -p $(BUILD)/cu
	cd $(BUILD)/cu && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(CU_TB_FILES)) --top tb_ksc_collector --seed 1
	cd $(BUILD)/cu && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(CU_TB_FILES)) --top tb_ksc_collector --seed 2
