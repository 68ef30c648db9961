# ============================================================================
# model.mk : Murphi model of the link credit flow
# ============================================================================

MODEL_LINK_BUILD := $(BUILD_DIR)/model_link

.PHONY: model-link
model-link:
	bash model/link/run.sh $(MODEL_LINK_BUILD)

MODEL_TARGETS += model-link
