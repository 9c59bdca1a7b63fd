# Requirement targets and model studies on seeded channel sectors

TGT_DIR := $(BUILD)/targets
TGT_MODEL_DIR := $(BUILD)/model
TGT_PYTHON ?= python3 -B
TGT_SEED ?= 1
TGT_SECTORS ?= 48
TGT_FULL_SECTORS ?= 2000
TGT_JOBS ?= 2
TGT_PPM_PER_POINT ?= 4
TGT_SNR_PER_POINT ?= 48
TGT_WL_SECTORS ?= 18
TGT_BYPASS ?= 0
# settle,window,lag of acquisition in place of the harness values, for example 8,96,3
TGT_ACQ ?=
# Target form of the zone design in place of the harness's, for example whole
TGT_DESIGN ?=
TGT_DESIGN_OPT = $(if $(TGT_DESIGN),--design $(TGT_DESIGN))
# Sectors at each PW50/T and OSR corner of the decision study
TGT_BOUNDS_PER_POINT ?= 4

TGT_BENCH := dv/tb/targets/targets.f
TGT_BENCH_2R := dv/tb/targets/targets_2r.f
TGT_CHANNEL := dv/tb/targets/chan.f

# LMS step shift of every zone of the target set, empty for LMS off, and
# the shift that targets-lms uses
TGT_LMS ?=
TGT_LMS_SHIFT ?= 3

# Frequency limit of every zone in ppm of its step, empty for the limit off
TGT_FLIM ?=

# ous_2r: the same seeded sectors with a second reader. The reduced set is
# smaller than ous_1r's to keep CI short. These sets run in acquisition
# bypass unless TGT2_BYPASS is 0, and TGT2_LMS sets a step shift to turn LMS
# on. targets-2r-acq runs the reduced set with both.
TGT2_SECTORS ?= 12
TGT2_FULL_SECTORS ?= 2000
TGT2_BYPASS ?= 1
TGT2_LMS ?=

.PHONY: targets targets-2r-acq targets-full targets-model targets-selftest targets-replay study-ppm study-wordlength study-bounds \
	targets-lms targets-2r targets-2r-full targets-2r-model study-ppm-2r study-bias

# $(call tgt_bench,RUNDIR[,FILES]): run the target bench on RUNDIR/sectors*.txt,
# one simulator per list file, all in parallel
define tgt_bench
	@set -e; pids=""; \
	for list in $(1)/sectors*.txt; do \
	  part=$$(basename $$list .txt); \
	  ( $(call sim_run,$(if $(2),$(2),$(TGT_BENCH)),ous_tgt_tb,$(TGT_SEED),+sectors=$$list +out=$(1)/dump) > $(1)/$$part.log 2>&1 \
	    || { echo "bench failed on $$list"; tail -20 $(1)/$$part.log; exit 1; } ) & pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; exit $$status
endef

targets:
	@rm -rf $(TGT_DIR)/reduced && mkdir -p $(TGT_DIR)/reduced/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py reduced $(TGT_DESIGN_OPT) --count $(TGT_SECTORS) --seed $(TGT_SEED) --bypass $(TGT_BYPASS) --acq "$(TGT_ACQ)" $(if $(TGT_FLIM),--freq-limit $(TGT_FLIM)) \
	  $(if $(TGT_LMS),--lms $(TGT_LMS)) \
	  --chunks $(TGT_JOBS) --jobs $(TGT_JOBS) --list $(TGT_DIR)/reduced/sectors.txt --designs $(TGT_DIR)/reduced/designs.json
	$(call tgt_bench,$(TGT_DIR)/reduced)
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_targets.py $(TGT_DIR)/reduced/dump \
	  --designs $(TGT_DIR)/reduced/designs.json --expect $(TGT_SECTORS) --jobs $(TGT_JOBS) \
	  --compare --summary $(TGT_DIR)/reduced/summary.json | tee $(TGT_DIR)/reduced/report.txt

# The reduced set again with LMS on in every zone, against the same float
# model, in a build folder of its own
targets-lms:
	@$(MAKE) --no-print-directory targets BUILD=$(BUILD)/lms TGT_LMS=$(TGT_LMS_SHIFT)

# The group-fit cross-check of the timing error runs on the reduced sets
# only, because it takes more than half of the report's time. The same
# holds for targets-2r-full.
targets-full:
	@rm -rf $(TGT_DIR)/full && mkdir -p $(TGT_DIR)/full/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py targets $(TGT_DESIGN_OPT) --count $(TGT_FULL_SECTORS) --seed $(TGT_SEED) --bypass $(TGT_BYPASS) --acq "$(TGT_ACQ)" $(if $(TGT_FLIM),--freq-limit $(TGT_FLIM)) \
	  --chunks $(TGT_JOBS) --jobs $(TGT_JOBS) --list $(TGT_DIR)/full/sectors.txt --designs $(TGT_DIR)/full/designs.json
	$(call tgt_bench,$(TGT_DIR)/full)
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_targets.py $(TGT_DIR)/full/dump \
	  --designs $(TGT_DIR)/full/designs.json --expect $(TGT_FULL_SECTORS) --jobs $(TGT_JOBS) --compare --no-fit \
	  --summary $(TGT_DIR)/full/summary.json | tee $(TGT_DIR)/full/report.txt

targets-2r:
	@rm -rf $(TGT_DIR)/reduced_2r && mkdir -p $(TGT_DIR)/reduced_2r/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py reduced $(TGT_DESIGN_OPT) --readers 2 --count $(TGT2_SECTORS) --seed $(TGT_SEED) --bypass $(TGT2_BYPASS) $(if $(TGT2_LMS),--lms $(TGT2_LMS)) \
	  --chunks $(TGT_JOBS) --jobs $(TGT_JOBS) --list $(TGT_DIR)/reduced_2r/sectors.txt --designs $(TGT_DIR)/reduced_2r/designs.json
	$(call tgt_bench,$(TGT_DIR)/reduced_2r,$(TGT_BENCH_2R))
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_targets.py $(TGT_DIR)/reduced_2r/dump \
	  --designs $(TGT_DIR)/reduced_2r/designs.json --expect $(TGT2_SECTORS) --jobs $(TGT_JOBS) \
	  --compare --summary $(TGT_DIR)/reduced_2r/summary.json | tee $(TGT_DIR)/reduced_2r/report.txt

# The reduced two-reader set with acquisition in front and LMS on (step
# shift 3), in a build folder of its own
targets-2r-acq:
	@$(MAKE) --no-print-directory targets-2r BUILD=$(BUILD)/acq_2r TGT2_BYPASS=0 TGT2_LMS=3

targets-2r-full:
	@rm -rf $(TGT_DIR)/full_2r && mkdir -p $(TGT_DIR)/full_2r/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py targets $(TGT_DESIGN_OPT) --readers 2 --count $(TGT2_FULL_SECTORS) --seed $(TGT_SEED) --bypass $(TGT2_BYPASS) $(if $(TGT2_LMS),--lms $(TGT2_LMS)) \
	  --chunks $(TGT_JOBS) --jobs $(TGT_JOBS) --list $(TGT_DIR)/full_2r/sectors.txt --designs $(TGT_DIR)/full_2r/designs.json
	$(call tgt_bench,$(TGT_DIR)/full_2r,$(TGT_BENCH_2R))
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_targets.py $(TGT_DIR)/full_2r/dump \
	  --designs $(TGT_DIR)/full_2r/designs.json --expect $(TGT2_FULL_SECTORS) --jobs $(TGT_JOBS) --compare --no-fit \
	  --summary $(TGT_DIR)/full_2r/summary.json | tee $(TGT_DIR)/full_2r/report.txt

# The reduced two-reader set through the bit-true Python datapath
targets-2r-model:
	@rm -rf $(TGT_MODEL_DIR)/targets_2r && mkdir -p $(TGT_MODEL_DIR)/targets_2r/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py reduced $(TGT_DESIGN_OPT) --readers 2 --count $(TGT2_SECTORS) --seed $(TGT_SEED) --bypass $(TGT2_BYPASS) $(if $(TGT2_LMS),--lms $(TGT2_LMS)) \
	  --list $(TGT_MODEL_DIR)/targets_2r/sectors.txt --designs $(TGT_MODEL_DIR)/targets_2r/designs.json
	@$(call sim_run,$(TGT_CHANNEL),ous_chan_dump,$(TGT_SEED),+sectors=$(TGT_MODEL_DIR)/targets_2r/sectors.txt +out=$(TGT_MODEL_DIR)/targets_2r/dump) \
	  > $(TGT_MODEL_DIR)/targets_2r/sim.log 2>&1 || { tail -20 $(TGT_MODEL_DIR)/targets_2r/sim.log; exit 1; }
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_targets.py $(TGT_MODEL_DIR)/targets_2r/dump --source model \
	  --designs $(TGT_MODEL_DIR)/targets_2r/designs.json --expect $(TGT2_SECTORS) --jobs $(TGT_JOBS) \
	  --summary $(TGT_MODEL_DIR)/targets_2r/summary.json | tee $(TGT_MODEL_DIR)/targets_2r/report.txt

# The reduced set through the bit-true Python datapath instead of the RTL
targets-model:
	@rm -rf $(TGT_MODEL_DIR)/targets && mkdir -p $(TGT_MODEL_DIR)/targets/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py reduced $(TGT_DESIGN_OPT) --count $(TGT_SECTORS) --seed $(TGT_SEED) --bypass $(TGT_BYPASS) --acq "$(TGT_ACQ)" $(if $(TGT_FLIM),--freq-limit $(TGT_FLIM)) \
	  --list $(TGT_MODEL_DIR)/targets/sectors.txt --designs $(TGT_MODEL_DIR)/targets/designs.json
	@$(call sim_run,$(TGT_CHANNEL),ous_chan_dump,$(TGT_SEED),+sectors=$(TGT_MODEL_DIR)/targets/sectors.txt +out=$(TGT_MODEL_DIR)/targets/dump) \
	  > $(TGT_MODEL_DIR)/targets/sim.log 2>&1 || { tail -20 $(TGT_MODEL_DIR)/targets/sim.log; exit 1; }
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_targets.py $(TGT_MODEL_DIR)/targets/dump --source model \
	  --designs $(TGT_MODEL_DIR)/targets/designs.json --expect $(TGT_SECTORS) --jobs $(TGT_JOBS) \
	  --summary $(TGT_MODEL_DIR)/targets/summary.json | tee $(TGT_MODEL_DIR)/targets/report.txt

study-ppm:
	@rm -rf $(TGT_DIR)/ppm && mkdir -p $(TGT_DIR)/ppm/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py ppm $(TGT_DESIGN_OPT) --count $(TGT_PPM_PER_POINT) --seed $(TGT_SEED) --bypass $(TGT_BYPASS) \
	  --chunks $(TGT_JOBS) --list $(TGT_DIR)/ppm/sectors.txt --designs $(TGT_DIR)/ppm/designs.json
	$(call tgt_bench,$(TGT_DIR)/ppm)
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_study.py ppm $(TGT_DIR)/ppm/dump \
	  --designs $(TGT_DIR)/ppm/designs.json --jobs $(TGT_JOBS) \
	  --summary $(TGT_DIR)/ppm/summary.json | tee $(TGT_DIR)/ppm/report.txt
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_study.py ppm $(TGT_DIR)/ppm/dump --source model \
	  --designs $(TGT_DIR)/ppm/designs.json --jobs $(TGT_JOBS) \
	  --summary $(TGT_DIR)/ppm/summary_model.json | tee $(TGT_DIR)/ppm/report_model.txt
	@rm -rf $(TGT_DIR)/snr && mkdir -p $(TGT_DIR)/snr/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py snr $(TGT_DESIGN_OPT) --count $(TGT_SNR_PER_POINT) --seed $(TGT_SEED) --bypass $(TGT_BYPASS) \
	  --chunks $(TGT_JOBS) --jobs $(TGT_JOBS) --list $(TGT_DIR)/snr/sectors.txt --designs $(TGT_DIR)/snr/designs.json
	$(call tgt_bench,$(TGT_DIR)/snr)
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_study.py snr $(TGT_DIR)/snr/dump \
	  --designs $(TGT_DIR)/snr/designs.json --jobs $(TGT_JOBS) \
	  --summary $(TGT_DIR)/snr/summary.json | tee $(TGT_DIR)/snr/report.txt

study-ppm-2r:
	@rm -rf $(TGT_DIR)/ppm_2r && mkdir -p $(TGT_DIR)/ppm_2r/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py ppm $(TGT_DESIGN_OPT) --readers 2 --count $(TGT_PPM_PER_POINT) --seed $(TGT_SEED) --bypass $(TGT2_BYPASS) \
	  --chunks $(TGT_JOBS) --list $(TGT_DIR)/ppm_2r/sectors.txt --designs $(TGT_DIR)/ppm_2r/designs.json
	$(call tgt_bench,$(TGT_DIR)/ppm_2r,$(TGT_BENCH_2R))
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_study.py ppm $(TGT_DIR)/ppm_2r/dump \
	  --designs $(TGT_DIR)/ppm_2r/designs.json --jobs $(TGT_JOBS) \
	  --summary $(TGT_DIR)/ppm_2r/summary.json | tee $(TGT_DIR)/ppm_2r/report.txt

study-wordlength:
	@rm -rf $(TGT_MODEL_DIR)/wordlength && mkdir -p $(TGT_MODEL_DIR)/wordlength/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py reduced $(TGT_DESIGN_OPT) --count $(TGT_WL_SECTORS) --seed $(TGT_SEED) --bypass $(TGT_BYPASS) \
	  --list $(TGT_MODEL_DIR)/wordlength/sectors.txt --designs $(TGT_MODEL_DIR)/wordlength/designs.json
	@$(call sim_run,$(TGT_CHANNEL),ous_chan_dump,$(TGT_SEED),+sectors=$(TGT_MODEL_DIR)/wordlength/sectors.txt +out=$(TGT_MODEL_DIR)/wordlength/dump) \
	  > $(TGT_MODEL_DIR)/wordlength/sim.log 2>&1 || { tail -20 $(TGT_MODEL_DIR)/wordlength/sim.log; exit 1; }
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_study.py wordlength $(TGT_MODEL_DIR)/wordlength/dump \
	  --designs $(TGT_MODEL_DIR)/wordlength/designs.json --expect $(TGT_WL_SECTORS) --jobs $(TGT_JOBS) \
	  --summary $(TGT_MODEL_DIR)/wordlength/summary.json | tee $(TGT_MODEL_DIR)/wordlength/report.txt

# Cramer-Rao bounds of acquisition over the harness window and a shorter one,
# then the channel's bounds on decisions beside the slicer's decision errors
# at the true instants for every target form
study-bounds:
	@$(TGT_PYTHON) dv/model/ous_bounds.py --snr 16 19 22
	@$(TGT_PYTHON) dv/model/ous_bounds.py --window 96 --settle 8 --snr 16
	@rm -rf $(TGT_MODEL_DIR)/bounds && mkdir -p $(TGT_MODEL_DIR)/bounds/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py bounds $(TGT_DESIGN_OPT) --count $(TGT_BOUNDS_PER_POINT) --seed $(TGT_SEED) --jobs $(TGT_JOBS) \
	  --chunks $(TGT_JOBS) --list $(TGT_MODEL_DIR)/bounds/sectors.txt --designs $(TGT_MODEL_DIR)/bounds/designs.json
	@set -e; pids=""; \
	for list in $(TGT_MODEL_DIR)/bounds/sectors*.txt; do \
	  part=$$(basename $$list .txt); \
	  ( $(call sim_run,$(TGT_CHANNEL),ous_chan_dump,$(TGT_SEED),+sectors=$$list +out=$(TGT_MODEL_DIR)/bounds/dump) > $(TGT_MODEL_DIR)/bounds/$$part.log 2>&1 \
	    || { echo "channel failed on $$list"; tail -20 $(TGT_MODEL_DIR)/bounds/$$part.log; exit 1; } ) & pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; exit $$status
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_decisions.py $(TGT_MODEL_DIR)/bounds/dump --expect $$((9 * $(TGT_BOUNDS_PER_POINT))) \
	  --jobs $(TGT_JOBS) --summary $(TGT_MODEL_DIR)/bounds/summary.json | tee $(TGT_MODEL_DIR)/bounds/report.txt

# Channel, model and measurement checked on channel-only dumps
targets-selftest:
	@rm -rf $(TGT_MODEL_DIR)/selftest && mkdir -p $(TGT_MODEL_DIR)/selftest/dump
	@$(TGT_PYTHON) dv/model/ous_selftest.py --write $(TGT_MODEL_DIR)/selftest/sectors.txt \
	  --designs $(TGT_MODEL_DIR)/selftest/designs.json
	@$(call sim_run,$(TGT_CHANNEL),ous_chan_dump,$(TGT_SEED),+sectors=$(TGT_MODEL_DIR)/selftest/sectors.txt +out=$(TGT_MODEL_DIR)/selftest/dump) \
	  > $(TGT_MODEL_DIR)/selftest/sim.log 2>&1 || { tail -20 $(TGT_MODEL_DIR)/selftest/sim.log; exit 1; }
	@$(TGT_PYTHON) dv/model/ous_selftest.py --designs $(TGT_MODEL_DIR)/selftest/designs.json \
	  --dumps $(TGT_MODEL_DIR)/selftest/dump

# Acquisition on nine clean preambles, traced step by step
study-bias:
	@rm -rf $(TGT_MODEL_DIR)/bias && mkdir -p $(TGT_MODEL_DIR)/bias/dump
	@$(TGT_PYTHON) dv/model/ous_bias.py --write $(TGT_MODEL_DIR)/bias/sectors.txt --designs $(TGT_MODEL_DIR)/bias/designs.json
	@$(call sim_run,$(TGT_CHANNEL),ous_chan_dump,$(TGT_SEED),+sectors=$(TGT_MODEL_DIR)/bias/sectors.txt +out=$(TGT_MODEL_DIR)/bias/dump) \
	  > $(TGT_MODEL_DIR)/bias/sim.log 2>&1 || { tail -20 $(TGT_MODEL_DIR)/bias/sim.log; exit 1; }
	@set -o pipefail; $(TGT_PYTHON) dv/model/ous_bias.py --designs $(TGT_MODEL_DIR)/bias/designs.json \
	  --dumps $(TGT_MODEL_DIR)/bias/dump | tee $(TGT_MODEL_DIR)/bias/report.txt

# One sector of a set alone, by its id on the miss list
TGT_SET ?= reduced
TGT_ID ?= 0
TGT_SET_COUNT = $(if $(filter full,$(TGT_SET)),$(TGT_FULL_SECTORS),$(TGT_SECTORS))

targets-replay:
	@rm -rf $(TGT_DIR)/replay && mkdir -p $(TGT_DIR)/replay/dump
	@$(TGT_PYTHON) dv/model/ous_sectors.py $(if $(filter full,$(TGT_SET)),targets,reduced) $(TGT_DESIGN_OPT) \
	  --count $(TGT_SET_COUNT) --seed $(TGT_SEED) --bypass $(TGT_BYPASS) --acq "$(TGT_ACQ)" $(if $(TGT_FLIM),--freq-limit $(TGT_FLIM)) --jobs $(TGT_JOBS) --only $(TGT_ID) \
	  --list $(TGT_DIR)/replay/sectors.txt --designs $(TGT_DIR)/replay/designs.json
	$(call tgt_bench,$(TGT_DIR)/replay)
	@$(TGT_PYTHON) dv/model/ous_targets.py $(TGT_DIR)/replay/dump --designs $(TGT_DIR)/replay/designs.json \
	  --expect 1 --jobs 1 --compare
