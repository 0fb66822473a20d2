# Writeback arbiter unit tests


WB_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv $(shell cat rtl/wb/wb.f) \
               dv/unit/wb/tb_ksc_writeback.sv
WB_RECLAIM_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv $(shell cat rtl/wb/wb.f) \
                       dv/unit/wb/tb_ksc_wb_reclaim.sv

# Seed, then plusargs: the reclaiming partition and the percentages of cycles that send, that
# block banks and that raise a clear
WB_RECLAIM_RUNS := 1:+reclaim_part=3:+send_percent=70:+blocked_percent=12:+clear_percent=3 \
                   2:+reclaim_part=0:+send_percent=90:+blocked_percent=25:+clear_percent=5 \
                   3:+reclaim_part=2:+send_percent=40:+blocked_percent=0:+clear_percent=1

.PHONY: test-wb test-wb-reclaim
test-wb: test-wb-reclaim
	mkdir -p $(BUILD)/wb
	cd $(BUILD)/wb && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(WB_TB_FILES)) --top tb_ksc_writeback --seed 1

test-wb-reclaim:
	@echo "test-wb-reclaim: writeback with and without reclaimed results in lockstep"
	mkdir -p $(BUILD)/wb-reclaim
	@failed=0; for run in $(WB_RECLAIM_RUNS); do \
	  seed=$${run%%:*}; args=$$(echo $${run#*:} | tr ':' ' '); \
	  echo "test-wb-reclaim: seed $$seed $$args"; \
	  (cd $(BUILD)/wb-reclaim && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	    $(addprefix $(CURDIR)/,$(WB_RECLAIM_TB_FILES)) --top tb_ksc_wb_reclaim --seed $$seed $$args) || failed=1; \
	done; exit $$failed
