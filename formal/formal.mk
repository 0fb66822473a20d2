# Formal proofs and the simulator runs of their properties

FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1500
FORMAL_JOBS ?= $(or $(JOBS),2)
# Longest first, so that the short proofs fill the other job
FORMAL_PROOFS := mem_tags:credit2 mem_tags:owner mem_tags:counts2 mem_tags:credit mem_tags:counts \
                 writeback:prove divergence:reach \
                 collector_flow:region collector_flow:handoff_bmc collector_flow:handoff scheduler:prove \
                 collector:rank collector:prove collector:order age_matrix:prove divergence:prove fifo:depth1 \
                 fifo:depth3 fifo:depth4

FORMAL_PKG := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv
FORMAL_SIM_FIFO := rtl/common/ksc_fifo.sv formal/fifo/ksc_fifo_formal.sv \
                   formal/fifo/tb_ksc_fifo_formal.sv
FORMAL_SIM_AGE := rtl/common/ksc_age_matrix.sv formal/age_matrix/ksc_age_matrix_formal.sv \
                  formal/age_matrix/tb_ksc_age_matrix_formal.sv
FORMAL_SIM_CU := $(FORMAL_PKG) rtl/common/ksc_age_matrix.sv $(shell cat rtl/cu/cu.f) \
                 formal/collector/ksc_collector_props.sv formal/collector/ksc_collector_order_props.sv \
                 formal/collector/ksc_collector_bind.sv \
                 formal/collector_flow/ksc_collector_flow_props.sv \
                 formal/collector_flow/ksc_collector_flow_bind.sv dv/unit/cu/tb_ksc_collector.sv
FORMAL_SIM_WB := $(FORMAL_PKG) $(shell cat rtl/wb/wb.f) formal/writeback/ksc_writeback_flow_props.sv \
                 formal/writeback/ksc_writeback_unit_bind.sv dv/unit/wb/tb_ksc_writeback.sv
FORMAL_SIM_SCHED := $(FORMAL_PKG) $(shell cat rtl/common/common.f) $(shell cat rtl/sched/sched.f) \
                    formal/scheduler/ksc_scheduler_props.sv formal/scheduler/ksc_scheduler_bind.sv \
                    dv/unit/sched/tb_ksc_scheduler.sv
FORMAL_SIM_DIV := $(FORMAL_PKG) $(shell cat rtl/common/common.f) $(shell cat rtl/div/div.f) \
                  formal/divergence/ksc_divergence_props.sv formal/divergence/ksc_divergence_bind.sv \
                  dv/unit/div/tb_ksc_divergence.sv
FORMAL_SIM_MEM := $(FORMAL_PKG) rtl/common/ksc_age_matrix.sv rtl/common/ksc_ram_1r1w.sv \
                  rtl/macros/fakeregfile_128x64.sv $(shell cat rtl/mem/mem.f) \
                  formal/mem_tags/ksc_mem_tags_props.sv formal/mem_tags/ksc_mem_credit_props.sv \
                  dv/unit/mem/tb_ksc_mem_pipe.sv
# Bind files of the memory properties for one and for two sub-cores
FORMAL_BIND_MEM1 := formal/mem_tags/ksc_mem_tags_bind.sv formal/mem_tags/ksc_mem_credit_bind.sv
FORMAL_BIND_MEM2 := formal/mem_tags/ksc_mem_tags_bind2.sv formal/mem_tags/ksc_mem_credit_bind2.sv

.PHONY: formal formal-proofs formal-sim formal-sim-fifo formal-sim-age formal-sim-cu \
        formal-sim-sched formal-sim-mem formal-sim-mem-1 formal-sim-mem-2 formal-sim-div formal-sim-wb \
        formal-bugs formal-bugs-cu \
        formal-bugs-div formal-bugs-wb formal-bugs-mem

FORMAL_RUN = $(PYTHON) formal/run.py --build $(FORMAL_BUILD) --timeout $(FORMAL_TIMEOUT) \
             --jobs $(FORMAL_JOBS) $(FORMAL_PROOFS)

# Run every proof and every property in the simulator side by side, the proofs with their summary table
formal: formal-proofs formal-sim

formal-proofs:
	@echo "== formal: proofs"
	@mkdir -p $(FORMAL_BUILD)
	$(FORMAL_RUN)

formal-sim: formal-sim-fifo formal-sim-age formal-sim-cu formal-sim-sched formal-sim-mem formal-sim-div formal-sim-wb

formal-sim-fifo:
	@echo "== formal-sim: FIFO properties, random stimulus"
	@mkdir -p $(FORMAL_BUILD)/sim/fifo
	cd $(FORMAL_BUILD)/sim/fifo && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FORMAL_SIM_FIFO)) --top tb_ksc_fifo_formal --seed 1

formal-sim-age:
	@echo "== formal-sim: age matrix properties, random stimulus"
	@mkdir -p $(FORMAL_BUILD)/sim/age_matrix
	cd $(FORMAL_BUILD)/sim/age_matrix && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FORMAL_SIM_AGE)) --top tb_ksc_age_matrix_formal --seed 1

formal-sim-cu:
	@echo "== formal-sim: collector ownership, order, rank, hand-off and region properties bound into the collector testbench"
	@mkdir -p $(FORMAL_BUILD)/sim/collector
	cd $(FORMAL_BUILD)/sim/collector && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FORMAL_SIM_CU)) --top tb_ksc_collector --seed 3

formal-sim-sched:
	@echo "== formal-sim: scheduler budget properties bound into the scheduler testbench"
	@mkdir -p $(FORMAL_BUILD)/sim/scheduler
	cd $(FORMAL_BUILD)/sim/scheduler && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FORMAL_SIM_SCHED)) --top tb_ksc_scheduler --seed 3

formal-sim-mem: formal-sim-mem-1 formal-sim-mem-2

formal-sim-mem-1 formal-sim-mem-2: formal-sim-mem-%:
	@echo "== formal-sim: memory tag properties bound into the memory pipe testbench, SubCores = $*"
	@mkdir -p $(FORMAL_BUILD)/sim/mem_tags$*
	cd $(FORMAL_BUILD)/sim/mem_tags$* && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FORMAL_SIM_MEM) $(FORMAL_BIND_MEM$*)) --top tb_ksc_mem_pipe \
	  -G SubCores=$* --seed 3

# Deliberate test bugs of the proofs, each in a copy of the tree (not run in CI)
formal-bugs: formal-bugs-cu formal-bugs-div formal-bugs-wb formal-bugs-mem

FORMAL_BUG_TABLE_cu := collector
FORMAL_BUG_TABLE_div := divergence
FORMAL_BUG_TABLE_wb := writeback

formal-bugs-cu formal-bugs-div formal-bugs-wb: formal-bugs-%:
	@echo "== formal: $* properties against deliberate test bugs"
	@mkdir -p $(FORMAL_BUILD)/bugs/$*
	$(PYTHON) formal/test_bugs.py --table formal/$(FORMAL_BUG_TABLE_$*)/bugs.py \
	  --build $(FORMAL_BUILD)/bugs/$* --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

formal-bugs-mem:
	@echo "== formal: memory tag and credit properties against deliberate test bugs"
	@mkdir -p $(FORMAL_BUILD)/bugs/mem_tags
	$(PYTHON) formal/mem_tags/test_bugs.py --build $(FORMAL_BUILD)/bugs/mem_tags --jobs $(FORMAL_JOBS)

formal-sim-div:
	@echo "== formal-sim: divergence reconvergence property and its invariants bound into the divergence testbench"
	@mkdir -p $(FORMAL_BUILD)/sim/divergence
	cd $(FORMAL_BUILD)/sim/divergence && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FORMAL_SIM_DIV)) --top tb_ksc_divergence --seed 1

formal-sim-wb:
	@echo "== formal-sim: writeback retire properties bound into the writeback testbench"
	@mkdir -p $(FORMAL_BUILD)/sim/writeback
	cd $(FORMAL_BUILD)/sim/writeback && $(SIM_RUN) $(SIM_FLAGS) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(FORMAL_SIM_WB)) --top tb_ksc_writeback --seed 1
