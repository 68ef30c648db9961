# ============================================================================
# model.mk : Murphi model of command dispatch, retire and abort
# ============================================================================

MODEL_RING_BUILD := $(BUILD_DIR)/model_ring

.PHONY: model-ring
model-ring:
	bash model/ring/run.sh $(MODEL_RING_BUILD)

MODEL_TARGETS += model-ring
