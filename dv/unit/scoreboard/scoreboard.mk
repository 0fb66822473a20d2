# Scoreboard unit test

# Simulator command, from the tools include when this fragment is run alone
ifndef SIM_RUN
include tools/tools.mk
endif

SCOREBOARD_BUILD := $(BUILD)/scoreboard
SCOREBOARD_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/sched/ksc_scoreboard.sv \
  dv/unit/scoreboard/tb_ksc_scoreboard.sv

.PHONY: test-scoreboard

# Run once from reset values and once from a random initial state
test-scoreboard:
	mkdir -p $(SCOREBOARD_BUILD)
	cd $(SCOREBOARD_BUILD) && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(SCOREBOARD_FILES)) --top tb_ksc_scoreboard --seed 1
	cd $(SCOREBOARD_BUILD) && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(SCOREBOARD_FILES)) --top tb_ksc_scoreboard --seed 2 \
	  $(call SIM_RANDOM_STATE,2,ksc_scoreboard)
