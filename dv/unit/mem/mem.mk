# Memory pipe unit test


MEM_TB_FILES := rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_age_matrix.sv \
                rtl/common/ksc_ram_1r1w.sv rtl/macros/fakeregfile_128x64.sv \
                $(shell cat rtl/mem/mem.f) dv/unit/mem/tb_ksc_mem_pipe.sv

# One run per sub-core count, each in a folder of its own
.PHONY: test-mem test-mem-1 test-mem-2
test-mem: test-mem-1 test-mem-2

test-mem-1 test-mem-2: test-mem-%:
	@echo "== test-mem: SubCores = $*"
	mkdir -p build/mem/sc$*
	cd build/mem/sc$* && $(SIM_RUN) -I $(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/,$(MEM_TB_FILES)) --top tb_ksc_mem_pipe -G SubCores=$* --seed 1
