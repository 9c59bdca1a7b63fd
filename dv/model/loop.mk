# Loop gain and gear sweep on channel-only dumps, through the Python datapath

LOOP_DIR := $(BUILD)/model/loop
LOOP_SEED ?= 3
LOOP_SECTORS ?= 240
LOOP_SWEEP ?= leaders
LOOP_CHUNKS ?= 8
LOOP_READERS ?= 1
LOOP_BYPASS ?= $(TGT_BYPASS)
# 1 also runs every program with the written bits as decisions
LOOP_AIDED ?= 0

.PHONY: study-loop

study-loop:
	@rm -rf $(LOOP_DIR) && mkdir -p $(LOOP_DIR)/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py targets $(TGT_DESIGN_OPT) --count $(LOOP_SECTORS) --seed $(LOOP_SEED) --bypass $(LOOP_BYPASS) --readers $(LOOP_READERS) \
	  --chunks $(LOOP_CHUNKS) --jobs $(TGT_JOBS) --list $(LOOP_DIR)/sectors.txt --designs $(LOOP_DIR)/designs.json
	@set -e; pids=""; \
	for list in $(LOOP_DIR)/sectors*.txt; do \
	  part=$$(basename $$list .txt); \
	  ( $(call sim_run,$(TGT_CHANNEL),ous_chan_dump,$(LOOP_SEED),+sectors=$$list +out=$(LOOP_DIR)/dump) > $(LOOP_DIR)/$$part.log 2>&1 \
	    || { echo "channel failed on $$list"; tail -20 $(LOOP_DIR)/$$part.log; exit 1; } ) & pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; exit $$status
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_loop_study.py $(LOOP_DIR)/dump --designs $(LOOP_DIR)/designs.json \
	  --expect $(LOOP_SECTORS) --sweep $(LOOP_SWEEP) --readers $(LOOP_READERS) $(if $(filter 1,$(LOOP_AIDED)),--aided) --jobs $(TGT_JOBS) \
	  --summary $(LOOP_DIR)/summary.json | tee $(LOOP_DIR)/report.txt

# Slips of the full set's first sectors, with the slicer and decision-aided;
# SLIP_SECTORS=2000 runs the whole set
SLIP_DIR := $(BUILD)/model/slips
SLIP_SEED ?= $(TGT_SEED)
SLIP_SECTORS ?= 200

.PHONY: study-slips

study-slips:
	@rm -rf $(SLIP_DIR) && mkdir -p $(SLIP_DIR)/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py targets $(TGT_DESIGN_OPT) --count $(SLIP_SECTORS) --seed $(SLIP_SEED) --bypass $(TGT_BYPASS) \
	  --chunks $(TGT_JOBS) --jobs $(TGT_JOBS) --list $(SLIP_DIR)/sectors.txt --designs $(SLIP_DIR)/designs.json
	@set -e; pids=""; \
	for list in $(SLIP_DIR)/sectors*.txt; do \
	  part=$$(basename $$list .txt); \
	  ( $(call sim_run,$(TGT_CHANNEL),ous_chan_dump,$(SLIP_SEED),+sectors=$$list +out=$(SLIP_DIR)/dump) > $(SLIP_DIR)/$$part.log 2>&1 \
	    || { echo "channel failed on $$list"; tail -20 $(SLIP_DIR)/$$part.log; exit 1; } ) & pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; exit $$status
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_slips.py $(SLIP_DIR)/dump --designs $(SLIP_DIR)/designs.json \
	  --expect $(SLIP_SECTORS) --jobs $(TGT_JOBS) --summary $(SLIP_DIR)/summary.json | tee $(SLIP_DIR)/report.txt
