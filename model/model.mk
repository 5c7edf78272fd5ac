# ============================================================================
# model.mk : Murphi protocol models
# ============================================================================

RUMUR        ?= rumur
MODEL_CC     ?= gcc
MODEL_LIMIT  ?= 900

# make model runs both models, then each with one fix removed,
# which must fail with its counterexample
model:
	@RUMUR=$(RUMUR) MODEL_CC=$(MODEL_CC) MODEL_LIMIT=$(MODEL_LIMIT) \
	  bash model/run_models.sh $(BUILD)/model
