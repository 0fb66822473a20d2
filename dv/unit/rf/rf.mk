# Register file, SECDED and RAM wrapper unit tests


RF_PKG_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv
RF_COMMON_FILES := $(shell cat rtl/common/common.f)
RF_FILES := $(shell cat rtl/rf/rf.f)

.PHONY: test-rf test-rf-secded test-rf-ram test-rf-regfile

test-rf: test-rf-secded test-rf-ram test-rf-regfile

test-rf-secded:
	mkdir -p $(BUILD)/rf/secded
	cd $(BUILD)/rf/secded && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(RF_PKG_FILES) rtl/common/ksc_secded_enc.sv \
	  rtl/common/ksc_secded_dec.sv dv/unit/rf/tb_ksc_secded.sv) --top tb_ksc_secded --seed 1

test-rf-ram:
	mkdir -p $(BUILD)/rf/ram
	cd $(BUILD)/rf/ram && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,rtl/macros/fakeregfile_128x64.sv rtl/common/ksc_ram_1r1w.sv \
	  dv/unit/rf/tb_ksc_ram_1r1w.sv) --top tb_ksc_ram_1r1w --seed 1

# Run once from reset values and once from a random initial state
test-rf-regfile:
	mkdir -p $(BUILD)/rf/regfile
	cd $(BUILD)/rf/regfile && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(RF_PKG_FILES) $(RF_COMMON_FILES) $(RF_FILES) \
	  dv/unit/rf/tb_ksc_regfile.sv) --top tb_ksc_regfile --seed 1
	cd $(BUILD)/rf/regfile && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(RF_PKG_FILES) $(RF_COMMON_FILES) $(RF_FILES) \
	  dv/unit/rf/tb_ksc_regfile.sv) --top tb_ksc_regfile --seed 2 \
	  --two-state=random:2 --two-state-module ksc_regfile
