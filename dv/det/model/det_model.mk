# Detector models: self-test, word-length study and the target runs

DET_MODEL_DIR := dv/det/model
DET_PYTHON ?= python3 -B

.PHONY: test-det-model

test-det-model:
	@mkdir -p $(BUILD)/det
	@set -o pipefail; $(DET_PYTHON) $(DET_MODEL_DIR)/ous_det_selftest.py | tee $(BUILD)/det/selftest.log; \
	  grep -q '^[0-9]* passed, 0 failed' $(BUILD)/det/selftest.log
