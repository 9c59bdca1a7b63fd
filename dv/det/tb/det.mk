# Top-level tests of ous_det, in the simulator and under Verilator

DET_DIR := dv/det/tb
DET_BUILD := $(BUILD)/det
DET_FILES := $(DET_DIR)/det.f
DET_TOP := ous_det_tb_top
DET_DUT := ous_det
DET_JOBS ?= 2

# test:seed pairs; DET_RAND_RUNS start from a random register state
DET_RUNS := smoke:1 regs:2 random_len:3 random_dest:4 prof_switch:5 backpressure:6 \
	long_stall:7 input_gaps:8 frame_err:9 invalid_prof:10 reset_mid:11 reset_pulse:35 \
	reset_first:36 random:12 irq_status:13 dd1_odd_sector:21 dd2_full_rate:22 dd4_commit_midstream:24 \
	dd5_reset_cut:25 dd6_first_bauds:26 dd7_empty_sector:27 dd8_tkeep_hole:28 alone:37
DET_RAND_RUNS := random_init:31 random_init:32

# Runs that fail today, listed in the known issues; outside CI until fixed
DET_KNOWN_RUNS := throughput:14 latency:15 dd3_short_switch:23 rate_sweep:29

# Longer and more seeds, outside CI
DET_FULL_RUNS := $(DET_RUNS) $(DET_KNOWN_RUNS) random:41 random:42 random:43 random:44 prof_switch:45 \
	prof_switch:46 backpressure:47 long_stall:48 reset_mid:49 reset_mid:50 random_len:51 \
	random_dest:52 frame_err:53 invalid_prof:54 irq_status:55 dd4_commit_midstream:56 \
	dd5_reset_cut:57 throughput:58 reset_pulse:59
DET_FULL_RAND_RUNS := $(DET_RAND_RUNS) random_init:61 random_init:62

# The model's self-test runs first in every list
DET_MODEL_FILES := $(DET_DIR)/det_model.f
DET_MODEL_TOP := tb_det_model_selftest

# One run: prints its verdict line and leaves a log. Arguments: test:seed,
# plain or rand, build folder.
define det_one
test=$${1%%:*}; seed=$${1##*:}; mode=$$2; build=$$3; \
log=$$build/$$test-$$seed.log; \
if [ "$$mode" = rand ]; then \
  $(call sim_run_rand,$(DET_FILES),$(DET_TOP),$$seed,$(DET_DUT),+TEST=$$test +SEED=$$seed $(port_trace)) >$$log 2>&1; \
else \
  $(call sim_run,$(DET_FILES),$(DET_TOP),$$seed,+TEST=$$test +SEED=$$seed $(port_trace)) >$$log 2>&1; \
fi; \
status=$$?; \
if [ $$status -eq 0 ] && grep -q "^PASS $$test seed $$seed" $$log; then \
  echo "PASS $$test seed $$seed"; \
else \
  echo "FAIL $$test seed $$seed ($$log)"; \
  grep -q -E "^(FAIL|ERROR)" $$log && grep -m 3 -E "^(FAIL|ERROR)" $$log | sed 's/^/    /' || tail -n 5 $$log | sed 's/^/    /'; \
fi
endef
export DET_ONE_SCRIPT = $(det_one)

# $(call det_suite,BUILD,RUNS,RAND_RUNS): the model self-test, every run,
# then one count; a run without a verdict fails
define det_suite
	@mkdir -p $(1)
	@rm -f $(1)/verdicts.txt
	@$(call sim_run,$(DET_MODEL_FILES),$(DET_MODEL_TOP),1,) > $(1)/model.log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q '^[0-9]* passed, 0 failed' $(1)/model.log; then \
	    echo "PASS model seed 1" | tee -a $(1)/verdicts.txt; \
	  else echo "FAIL model seed 1 ($(1)/model.log)" | tee -a $(1)/verdicts.txt; fi
	@( for run in $(2); do echo "$$run plain $(1)"; done; \
	   for run in $(3); do echo "$$run rand $(1)"; done ) | \
	  xargs -P $(DET_JOBS) -L 1 bash -c "$$DET_ONE_SCRIPT" det_one | tee -a $(1)/verdicts.txt
	@pass=$$(grep -c '^PASS' $(1)/verdicts.txt); \
	  total=$$(( $(words $(2)) + $(words $(3)) + 1 )); \
	  for run in $(2) $(3); do \
	    grep -q -E "^(PASS|FAIL) $${run%%:*} seed $${run##*:}( |$$)" $(1)/verdicts.txt || \
	      echo "FAIL $$run: no verdict"; \
	  done; \
	  grep -h '^MEASURE' $(1)/*.log 2>/dev/null | sort -u; \
	  echo "$$pass passed, $$(( total - pass )) failed"; \
	  [ $$pass -eq $$total ]
endef

.PHONY: test-det test-det-full test-det-known test-det-verilator test-det-replay test-det-sv-model

test-det:
	$(call det_suite,$(DET_BUILD),$(DET_RUNS),$(DET_RAND_RUNS))

test-det-full:
	$(call det_suite,$(DET_BUILD)/full,$(DET_FULL_RUNS),$(DET_FULL_RAND_RUNS))

test-det-known:
	$(call det_suite,$(DET_BUILD)/known,$(DET_KNOWN_RUNS),)

test-det-sv-model:
	@mkdir -p $(DET_BUILD)
	@$(call sim_run,$(DET_MODEL_FILES),$(DET_MODEL_TOP),1,) > $(DET_BUILD)/model.log 2>&1; \
	  status=$$?; tail -n 3 $(DET_BUILD)/model.log; \
	  test $$status -eq 0 && grep -q '^[0-9]* passed, 0 failed' $(DET_BUILD)/model.log

# Replay of a stimulus file from the Python harness:
# make test-det-replay DET_STIM=stim.txt DET_DUMP=dump.txt
DET_SEED ?= 1
test-det-replay:
	@test -n "$(DET_STIM)" && test -n "$(DET_DUMP)" || \
	  { echo "FAIL replay: DET_STIM and DET_DUMP must be given"; exit 1; }
	@test -r "$(DET_STIM)" || { echo "FAIL replay: cannot read $(DET_STIM)"; exit 1; }
	@mkdir -p $(DET_BUILD)
	@$(call sim_run,$(DET_FILES),$(DET_TOP),$(DET_SEED),+TEST=replay +SEED=$(DET_SEED) \
	  +DET_STIM=$(abspath $(DET_STIM)) +DET_DUMP=$(abspath $(DET_DUMP)) +WATCHDOG=20000000) \
	  > $(DET_BUILD)/replay.log 2>&1; status=$$?; \
	  grep -E '^(MEASURE|PASS|FAIL|ERROR)' $(DET_BUILD)/replay.log | head -n 20; \
	  test $$status -eq 0 && grep -q '^PASS replay' $(DET_BUILD)/replay.log

# Verilator: one build, the same runs; those from a random register state
# use +verilator+rand+reset+2
DET_VLT_BUILD := $(BUILD)/det_vlt
DET_VLT_FLAGS := --binary --timing --assert --timescale 1ns/1ps --coverage-line --coverage-user \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -j $(DET_JOBS) --top-module $(DET_TOP) \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" $(DET_DIR)/coverage.vlt

define det_vlt_one
test=$${1%%:*}; seed=$${1##*:}; mode=$$2; build=$$3; log=$$build/$$test-$$seed.log; \
extra=""; [ "$$mode" = rand ] && extra="+verilator+rand+reset+2"; \
$$build/obj/tb +TEST=$$test +SEED=$$seed +verilator+seed+$$seed $$extra \
  +verilator+coverage+file+$$build/cov-$$test-$$seed.dat >$$log 2>&1; \
status=$$?; \
if [ $$status -eq 0 ] && grep -q "^PASS $$test seed $$seed" $$log; then \
  echo "PASS $$test seed $$seed"; \
else \
  echo "FAIL $$test seed $$seed ($$log)"; \
  grep -q -E "^(FAIL|ERROR|%Error)" $$log && grep -m 3 -E "^(FAIL|ERROR|%Error)" $$log | sed 's/^/    /' || tail -n 5 $$log | sed 's/^/    /'; \
fi
endef
export DET_VLT_ONE_SCRIPT = $(det_vlt_one)

test-det-verilator:
	@mkdir -p $(DET_VLT_BUILD)
	@rm -f $(DET_VLT_BUILD)/verdicts.txt $(DET_VLT_BUILD)/cov-*.dat
	@verilator $(DET_VLT_FLAGS) -f $(DET_FILES) -Mdir $(DET_VLT_BUILD)/obj -o tb \
	  > $(DET_VLT_BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(DET_VLT_BUILD)/build.log; echo "FAIL build ($(DET_VLT_BUILD)/build.log)"; exit 1; }
	@( for run in $(DET_RUNS); do echo "$$run plain $(DET_VLT_BUILD)"; done; \
	   for run in $(DET_RAND_RUNS); do echo "$$run rand $(DET_VLT_BUILD)"; done ) | \
	  xargs -P $(DET_JOBS) -L 1 bash -c "$$DET_VLT_ONE_SCRIPT" det_vlt_one | tee $(DET_VLT_BUILD)/verdicts.txt
	@verilator_coverage --write $(DET_VLT_BUILD)/coverage.dat $(DET_VLT_BUILD)/cov-*.dat \
	  > $(DET_VLT_BUILD)/coverage.txt 2>&1 || echo "FAIL coverage files not merged"
	@pass=$$(grep -c '^PASS' $(DET_VLT_BUILD)/verdicts.txt); \
	  total=$$(( $(words $(DET_RUNS)) + $(words $(DET_RAND_RUNS)) )); \
	  for run in $(DET_RUNS) $(DET_RAND_RUNS); do \
	    grep -q -E "^(PASS|FAIL) $${run%%:*} seed $${run##*:}( |$$)" $(DET_VLT_BUILD)/verdicts.txt || \
	      echo "FAIL $$run: no verdict"; \
	  done; \
	  echo "ous_det under Verilator: $$pass passed, $$(( total - pass )) failed"; \
	  [ $$pass -eq $$total ]
