# Writeback arbiter unit test


WB_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv $(shell cat rtl/wb/wb.f) \
               dv/unit/wb/tb_ksc_writeback.sv

.PHONY: test-wb
test-wb:
	mkdir -p $(BUILD)/wb
	cd $(BUILD)/wb && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(WB_TB_FILES)) --top tb_ksc_writeback --seed 1
