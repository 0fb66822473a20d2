# Kapok-SC build and test

SHELL := /bin/bash
.DEFAULT_GOAL := all

BUILD ?= build
TOP := ksc_core
CORE_F := rtl/ksc_core.f

include tools/tools.mk

PYTHON ?= python3

# Lint waivers, each with its reason:
#  SYNCASYNCNET  assertion disable-iff conditions read the asynchronous reset synchronously
VERILATOR_WAIVERS := -Wno-SYNCASYNCNET

.PHONY: all lint lint-verilator lint-slang elab test clean

all: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	@echo "== lint: Verilator -Wall on $(TOP)"
	verilator --lint-only -Wall $(VERILATOR_WAIVERS) --top-module $(TOP) -f $(CORE_F)

lint-slang:
	@echo "== lint: slang on $(TOP)"
	slang --top $(TOP) -f $(CORE_F) --error-limit=50

elab:
	@echo "== elab: $(TOP) read whole for latches, loops and undriven or multiply driven nets"
	@mkdir -p $(BUILD)/elab
	$(ELAB_RUN) --top $(TOP) $(ELAB_FLAGS) -f $(CORE_F)

clean:
	rm -rf $(BUILD)

# Unit and top-level test fragments
include dv/fma/fma.mk
include dv/unit/sched/sched.mk
include dv/unit/div/div.mk
include dv/unit/cu/cu.mk
include dv/unit/int/int.mk
include dv/unit/slot/slot.mk
include dv/unit/safety/safety.mk
include dv/unit/rf/rf.mk
include dv/unit/fetch/fetch.mk
include dv/unit/scoreboard/scoreboard.mk
include dv/unit/wb/wb.mk
include dv/unit/mem/mem.mk
include dv/top.mk
