# Arithmetic and decode of the reference model against SoftFloat and the instruction set's rules

ifndef SIM_RUN
include tools/tools.mk
endif

TB_BUILD ?= build/tb
PYTHON ?= python3
FP_MODEL_F := dv/model/fp_model.f
FP_VECTORS := $(TB_BUILD)/fp_vectors.txt
FP_VECTOR_SEED ?= 1

.PHONY: test-fp-model

# Write the vectors, then run them through the model, passing on the pass line only
test-fp-model:
	@echo "== FP model check against SoftFloat and the packed FP16 reference"
	@mkdir -p $(TB_BUILD)
	@{ $(PYTHON) dv/model/gen_fp_vectors.py --seed $(FP_VECTOR_SEED) --out $(FP_VECTORS) && \
	   $(SIM_RUN) $(SIM_FLAGS) -f $(FP_MODEL_F) --top ksc_fp_model_tb +VECTORS=$(FP_VECTORS); } \
	  > $(TB_BUILD)/test-fp-model.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && ! grep -q "^TEST fp_model PASSED" $(TB_BUILD)/test-fp-model.log; then rc=1; fi; \
	  echo $$rc > $(TB_BUILD)/test-fp-model.rc; \
	  grep -h "^FP model check: .* vectors\|^FP vectors: fewer" $(TB_BUILD)/test-fp-model.log | tail -1; \
	  grep -h "^TEST " $(TB_BUILD)/test-fp-model.log || echo "TEST fp_model did not finish (see $(TB_BUILD)/test-fp-model.log)"; \
	  exit $$rc
