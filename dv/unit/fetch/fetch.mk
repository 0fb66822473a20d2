# Fetch and decoder unit tests

# Simulator command, from the tools include when this fragment is run alone
ifndef SIM_RUN
include tools/tools.mk
endif

FETCH_BUILD := $(or $(BUILD),build)/fetch
FETCH_PKG_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv
FETCH_FILES := rtl/fetch/ksc_decode.sv rtl/fetch/ksc_fetch.sv

.PHONY: test-fetch test-fetch-decode test-fetch-buffer

test-fetch: test-fetch-decode test-fetch-buffer

test-fetch-decode:
	mkdir -p $(FETCH_BUILD)/decode
	cd $(FETCH_BUILD)/decode && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FETCH_PKG_FILES) rtl/fetch/ksc_decode.sv \
	  dv/unit/fetch/tb_ksc_decode.sv) --top tb_ksc_decode --seed 1

# Run once from reset values and once from a random initial state
test-fetch-buffer:
	mkdir -p $(FETCH_BUILD)/buffer
	cd $(FETCH_BUILD)/buffer && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FETCH_PKG_FILES) $(FETCH_FILES) \
	  dv/unit/fetch/tb_ksc_fetch.sv) --top tb_ksc_fetch --seed 1
	cd $(FETCH_BUILD)/buffer && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FETCH_PKG_FILES) $(FETCH_FILES) \
	  dv/unit/fetch/tb_ksc_fetch.sv) --top tb_ksc_fetch --seed 2 \
	  $(call SIM_RANDOM_STATE,2,ksc_fetch)
