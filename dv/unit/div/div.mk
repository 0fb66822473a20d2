# Divergence unit test


DIV_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv $(shell cat rtl/common/common.f) \
                $(shell cat rtl/div/div.f) dv/unit/div/tb_ksc_divergence.sv

.PHONY: test-div
test-div:
	@echo "test-div: divergence unit testbench"
	mkdir -p $(BUILD)/div
	cd $(BUILD)/div && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(DIV_TB_FILES)) --top tb_ksc_divergence --seed 1
