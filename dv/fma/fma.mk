# FMA pipe test


FMA_BUILD    := $(BUILD)/fma
FMA_SEED     ?= 1
FMA_PER_MODE ?= 2000
FMA_REF_CHECKS ?= 5000
FMA_VECTORS  := $(FMA_BUILD)/vectors_seed$(FMA_SEED).txt

.PHONY: test-fma

# Check the binary16 and FDOT2 reference against SoftFloat, generate vectors and run the testbench
test-fma:
	@mkdir -p $(FMA_BUILD)
	$(or $(PYTHON),python3) dv/fma/fp16_ref.py $(FMA_REF_CHECKS)
	$(or $(PYTHON),python3) dv/fma/gen_fma_vectors.py --out $(FMA_VECTORS) --seed $(FMA_SEED) --per-mode $(FMA_PER_MODE)
	$(SIM_RUN) $(SIM_FLAGS) -f dv/fma/tb_fma.f --top tb_ksc_fma_pipe --seed $(FMA_SEED) +vectors=$(FMA_VECTORS)
