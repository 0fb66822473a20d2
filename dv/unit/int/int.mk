# INT32 pipe unit test


INT_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_pipe_envelope.sv rtl/common/ksc_lane_pipe.sv \
                rtl/common/ksc_csa_tree.sv \
                $(shell cat rtl/int/int.f) \
                dv/unit/int/tb_ksc_int_pipe.sv

.PHONY: test-int
test-int:
	mkdir -p $(BUILD)/int
	cd $(BUILD)/int && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(INT_TB_FILES)) --top tb_ksc_int_pipe --seed 1
