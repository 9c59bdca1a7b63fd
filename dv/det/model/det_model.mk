# Detector models: self-test, word-length study and the target runs

DET_MODEL_DIR := dv/det/model
DET_PYTHON ?= python3 -B

.PHONY: test-det-model

test-det-model:
	@mkdir -p $(BUILD)/det
	@set -o pipefail; $(DET_PYTHON) $(DET_MODEL_DIR)/ous_det_selftest.py | tee $(BUILD)/det/selftest.log; \
	  grep -q '^[0-9]* passed, 0 failed' $(BUILD)/det/selftest.log

# Bit error rates of the float, bit-true and one-class detectors on 2,000
# seeded sectors a point, around each detector's BER 1e-4 crossing
DET_MODEL_BUILD := $(BUILD)/det
DET_SEED ?= 1
DET_SECTORS ?= 2000
DET_JOBS ?= 2
DET_PW50 ?= 1.6 2.0 2.6
DET_WL_SECTORS ?= 300
DET_WL_PW50 ?= 2.0
DET_STUDY := $(DET_PYTHON) $(DET_MODEL_DIR)/ous_det_targets.py
comma := ,
space := $(subst ,, )

.PHONY: study-det-ber study-det-wordlength targets-det targets-det-full

study-det-ber:
	@mkdir -p $(DET_MODEL_BUILD)/ber
	@set -o pipefail; $(DET_STUDY) ber --pw50 $(subst $(space),$(comma),$(strip $(DET_PW50))) --sectors $(DET_SECTORS) \
	  --seed $(DET_SEED) --jobs $(DET_JOBS) --summary $(DET_MODEL_BUILD)/ber/summary.json | tee $(DET_MODEL_BUILD)/ber/report.txt

study-det-wordlength:
	@mkdir -p $(DET_MODEL_BUILD)/wordlength
	@set -o pipefail; $(DET_STUDY) wordlength --pw50 $(DET_WL_PW50) --sectors $(DET_WL_SECTORS) --seed $(DET_SEED) \
	  --jobs $(DET_JOBS) --summary $(DET_MODEL_BUILD)/wordlength/summary.json | tee $(DET_MODEL_BUILD)/wordlength/report.txt

# $(call det_replay,DIR): the bench's replay run on DIR/stim.txt, then the
# comparison of its dump with the bit-true model. A missing or failed run fails.
define det_replay
rm -f $(1)/dump.txt; \
	$(MAKE) --no-print-directory test-det-replay DET_STIM=$(1)/stim.txt DET_DUMP=$(1)/dump.txt > $(1)/replay.log 2>&1 \
	  || { tail -n 20 $(1)/replay.log; echo "replay run failed, log in $(1)/replay.log"; exit 1; }; \
	$(DET_STUDY) check --stimulus $(1)/stim.txt --dump $(1)/dump.txt
endef

# A few sectors with the framing corners and backpressure, for CI
DET_SHORT_SECTORS ?= 9
DET_SHORT_BAUDS ?= 600

targets-det:
	@mkdir -p $(DET_MODEL_BUILD)/short
	@$(DET_STUDY) stimulus --pw50 1.6,2.0,2.6 --sectors $(DET_SHORT_SECTORS) --bauds $(DET_SHORT_BAUDS) --snr 20 \
	  --backpressure 70 --seed $(DET_SEED) --out $(DET_MODEL_BUILD)/short/stim.txt --expect $(DET_MODEL_BUILD)/short/expect.txt
	@$(call det_replay,$(DET_MODEL_BUILD)/short)

# 2,000 sectors of 4,096 bits at each PW50, at the float model's BER 1e-4 SNR
targets-det-full: study-det-ber
	@status=0; for pw50 in $(DET_PW50); do \
	  dir=$(DET_MODEL_BUILD)/full/pw$$pw50; mkdir -p $$dir; \
	  $(DET_STUDY) stimulus --pw50 $$pw50 --plain --sectors $(DET_SECTORS) --seed $(DET_SEED) \
	    --summary $(DET_MODEL_BUILD)/ber/summary.json --out $$dir/stim.txt || { status=1; continue; }; \
	  ( $(call det_replay,$$dir) ) || status=1; \
	done; exit $$status
