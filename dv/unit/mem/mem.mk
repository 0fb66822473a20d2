# Memory pipe unit test

MEM_BUILD ?= $(BUILD)/mem

MEM_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_age_matrix.sv \
                rtl/common/ksc_ram_1r1w.sv rtl/macros/fakeregfile_128x64.sv \
                $(shell cat rtl/mem/mem.f) dv/unit/mem/tb_ksc_mem_pipe.sv

# One run per sub-core count, each in a folder of its own
.PHONY: test-mem test-mem-1 test-mem-2 test-mem-tie-bugs test-mem-reclaim-bugs
test-mem: test-mem-1 test-mem-2

test-mem-1 test-mem-2: test-mem-%:
	@echo "== test-mem: SubCores = $*"
	mkdir -p $(MEM_BUILD)/sc$*
	cd $(MEM_BUILD)/sc$* && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(MEM_TB_FILES)) --top tb_ksc_mem_pipe -G SubCores=$* --seed 1

# Deliberate test bugs of the queue tie rule, each on a copy in the build folder
test-mem-tie-bugs:
	@echo "== test-mem-tie-bugs: deliberate test bugs of the tie rule, on copies in $(MEM_BUILD)/tie_bugs"
	SIM_RUN="$(SIM_RUN)" dv/unit/mem/tie_bugs.sh $(MEM_BUILD)/tie_bugs

# Deliberate test bugs of the reclaim rules and of the fault cause after a flush, each on a copy
test-mem-reclaim-bugs:
	@echo "== test-mem-reclaim-bugs: deliberate test bugs of the reclaim and flush rules, on copies in $(MEM_BUILD)/reclaim_bugs"
	SIM_RUN="$(SIM_RUN) $(SIM_FLAGS)" dv/unit/mem/reclaim_bugs.sh $(MEM_BUILD)/reclaim_bugs
