# Top-level tests of ous_1r and ous_2r, in the simulator and under Verilator

TB_DIR := dv/tb
TB_BUILD := $(BUILD)/tb
TB_VLT_BUILD := $(BUILD)/tb_vlt
TB_FILES := $(TB_DIR)/tb.f
TB_TOP := ous_tb_top
TB_DUT := ous_1r
TB_JOBS ?= 2

# test:seed pairs; TB_RAND_RUNS start from a random register state
TB_RUNS := regs:1 zero_phase:2 seven:3 sync_window:4 sync_end:5 osr125:6 osr200:7 osr333:8 \
	osr_switch:9 conflicts:10 backpressure:11 long_stall:12 close_lost:13 reset_mid:14 \
	phase_clamp:15 loop_latency:16 random:17 random:18 seq_stress:1 seq_stress:2 \
	seq_stress:3 copy_edges:19 hold:20 step_sat:21 weak_sector:22 gain_limits:23 \
	close_hole:24 status_timing:25 lms_regs:41 lms_pw50:42 lms_pw50:43 lms_hold:44 lms_off:45 lms_zone:46 \
	acq_latency:41 acq_jump:42 acq_hold:43 acq_asperity:44 acq_gap:45 acq_half:46 acq_none:47 \
	acq_short:48 acq_fields:49 acq_timing:50 nco_steps:61 nco_handoff:62 nco_freq_limit:63 \
	tdest_zones:64 reset_pulse:71 reset_loop:73
TB_RAND_RUNS := random_init:31 random_init:40
TB_RUNS += cover_zones:61

# ous_2r: its own tests, then the ous_1r tests that apply to two readers.
# CI runs TB2_RUNS; TB2_FULL_RUNS adds the rest of the ous_1r set.
TB2_FILES := $(TB_DIR)/tb_2r.f
TB2_BUILD := $(BUILD)/tb_2r
TB2_DUT := ous_2r
TB2_OWN_RUNS := offsets:41 offset_wrap:42 lane7_offset:43 asperity_one:44 lookahead:45 \
	random_2r:47 acq_2r:61 acq_asperity_2r:62 lms_hold_2r:63 lms_snap_2r:64 zone_switch_2r:65 \
	acq_fail_2r:66 acq_deadline_2r:67 acq_offset_clamp_2r:68
TB2_RUNS := $(TB2_OWN_RUNS) regs:1 zero_phase:2 seven:3 osr125:6 osr333:8 phase_clamp:15 \
	loop_latency:16 hold:20 random:17 reset_mid:14 acq_timing:50 nco_steps:61 nco_handoff:62 \
	nco_freq_limit:63 acq_hold:43 acq_latency:41 acq_half:46 acq_asperity:44 lms_regs:41 \
	tdest_zones:64 reset_pulse:72 reset_loop:74
TB2_RUNS += cover_zones:61
TB2_RAND_RUNS := random_init:31
TB2_FULL_RUNS := $(TB2_RUNS) sync_window:4 sync_end:5 osr200:7 osr_switch:9 conflicts:10 \
	backpressure:11 long_stall:12 close_lost:13 random:18 seq_stress:1 copy_edges:19 \
	step_sat:21 weak_sector:22 gain_limits:23 offsets:51 offset_wrap:52 random_2r:53 random_2r:54

# PORT_TRACE=1 writes every port change of each run beside its log, so that
# two builds can be compared run by run. The detector's and the chained
# benches take it too.
port_trace = $(if $(PORT_TRACE),+PORT_TRACE=$$build/$$test-$$seed.trc)

# One run: prints its verdict line and leaves a log. Arguments: test:seed,
# plain or rand, file list, log folder, design top.
define tb_one
test=$${1%%:*}; seed=$${1##*:}; mode=$$2; files=$$3; build=$$4; dut=$$5; \
log=$$build/$$test-$$seed.log; \
if [ "$$mode" = rand ]; then \
  $(call sim_run_rand,$$files,$(TB_TOP),$$seed,$$dut,+TEST=$$test +SEED=$$seed $(port_trace)) >$$log 2>&1; \
else \
  $(call sim_run,$$files,$(TB_TOP),$$seed,+TEST=$$test +SEED=$$seed $(port_trace)) >$$log 2>&1; \
fi; \
status=$$?; \
if [ $$status -eq 0 ] && grep -q "^PASS $$test seed $$seed" $$log; then \
  echo "PASS $$test seed $$seed"; \
else \
  echo "FAIL $$test seed $$seed ($$log)"; \
  grep -q -E "^(FAIL|ERROR)" $$log && grep -m 3 -E "^(FAIL|ERROR)" $$log | sed 's/^/    /' || tail -n 5 $$log | sed 's/^/    /'; \
fi
endef
export TB_ONE_SCRIPT = $(tb_one)

# $(call tb_suite,FILES,BUILD,DUT,RUNS,RAND_RUNS): every run, then one count
define tb_suite
	@mkdir -p $(2)
	@rm -f $(2)/verdicts.txt
	@( for run in $(4); do echo "$$run plain $(1) $(2) $(3)"; done; \
	   for run in $(5); do echo "$$run rand $(1) $(2) $(3)"; done ) | \
	  xargs -P $(TB_JOBS) -L 1 bash -c "$$TB_ONE_SCRIPT" tb_one | tee $(2)/verdicts.txt
	@pass=$$(grep -c '^PASS' $(2)/verdicts.txt); fail=$$(grep -c '^FAIL' $(2)/verdicts.txt); \
	  total=$$(( $(words $(4)) + $(words $(5)) )); \
	  missing=$$(( total - pass - fail )); fail=$$(( fail + missing )); \
	  for run in $(4) $(5); do \
	    grep -q -E "^(PASS|FAIL) $${run%%:*} seed $${run##*:}( |$$)" $(2)/verdicts.txt || \
	      echo "FAIL $$run: no verdict"; \
	  done; \
	  grep -h '^MEASURE' $(2)/*.log 2>/dev/null | sort -u; \
	  echo "$$pass passed, $$fail failed"; \
	  [ $$fail -eq 0 ]
endef

.PHONY: test-top test-top-vlt test-top-2r test-top-2r-full

test-top:
	$(call tb_suite,$(TB_FILES),$(TB_BUILD),$(TB_DUT),$(TB_RUNS),$(TB_RAND_RUNS))

test-top-2r:
	$(call tb_suite,$(TB2_FILES),$(TB2_BUILD),$(TB2_DUT),$(TB2_RUNS),$(TB2_RAND_RUNS))

test-top-2r-full:
	$(call tb_suite,$(TB2_FILES),$(TB2_BUILD)/full,$(TB2_DUT),$(TB2_FULL_RUNS),$(TB2_RAND_RUNS) random_init:40)

# Verilator: one coverage build per top. The runs from a random register
# state use the same build with +verilator+rand+reset+2, and the others
# start from zeros. The model is compiled without optimization, because
# the build takes most of the time: on a loaded machine the ous_1r build
# took 4 minutes instead of 15, and its runs 1.5 minutes instead of 0.5.
TB_VLT_FLAGS := --binary --timing --assert --timescale 1ns/1ps --coverage-line --coverage-user \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -j $(TB_JOBS) --top-module $(TB_TOP) \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" $(TB_DIR)/coverage.vlt
TB2_VLT_BUILD := $(BUILD)/tb_2r_vlt

# Runs of each top: those of test-top and test-top-2r, and on ous_2r the
# ous_1r tests that reach the sync window edges, the FIFO limits, the step
# clamp, and acquisition and LMS with two readers
TB_VLT_RUNS = $(TB_RUNS)
TB_VLT_RAND_RUNS = $(TB_RAND_RUNS)
TB2_VLT_RUNS = $(TB2_RUNS) sync_window:4 close_lost:13 step_sat:21 acq_jump:42 acq_gap:45 \
	acq_fields:49 acq_none:47 acq_short:48 lms_pw50:42 lms_off:45 lms_zone:46
TB2_VLT_RAND_RUNS = $(TB2_RAND_RUNS)

# One run: prints its verdict and adds it to the verdicts of its build.
# Arguments: test:seed, plain or rand, build folder.
define tb_vlt_one
test=$${1%%:*}; seed=$${1##*:}; mode=$$2; build=$$3; log=$$build/$$test-$$seed.log; \
extra=""; [ "$$mode" = rand ] && extra="+verilator+rand+reset+2"; \
$$build/obj/tb +TEST=$$test +SEED=$$seed +verilator+seed+$$seed $$extra \
  +verilator+coverage+file+$$build/cov-$$test-$$seed.dat >$$log 2>&1; \
status=$$?; \
if [ $$status -eq 0 ] && grep -q "^PASS $$test seed $$seed" $$log; then \
  verdict="PASS $$test seed $$seed"; \
else \
  verdict="FAIL $$test seed $$seed ($$log)"; \
fi; \
echo "$$verdict" >> $$build/verdicts.txt; echo "$$verdict"; \
case "$$verdict" in FAIL*) \
  grep -q -E "^(FAIL|ERROR|%Error)" $$log && grep -m 3 -E "^(FAIL|ERROR|%Error)" $$log | sed 's/^/    /' || tail -n 5 $$log | sed 's/^/    /';; \
esac
endef
export TB_VLT_ONE_SCRIPT = $(tb_vlt_one)

# $(call tb_vlt_build,FILES,BUILD): the build of one top
define tb_vlt_build
	@mkdir -p $(2)
	@rm -f $(2)/verdicts.txt $(2)/cov-*.dat $(2)/coverage.dat
	@verilator $(TB_VLT_FLAGS) -f $(1) -Mdir $(2)/obj -o tb > $(2)/build.log 2>&1 || \
	  { tail -n 40 $(2)/build.log; echo "FAIL build of $(1) ($(2)/build.log)"; exit 1; }
endef

# $(call tb_vlt_list,BUILD,RUNS,RAND_RUNS): the run lines of one top
tb_vlt_list = for run in $(2); do echo "$$run plain $(1)"; done; \
	for run in $(3); do echo "$$run rand $(1)"; done;

# $(call tb_vlt_count,NAME,BUILD,RUNS,RAND_RUNS): merged coverage and one
# count for a top; a run without a verdict fails
define tb_vlt_count
verilator_coverage --write $(2)/coverage.dat $(2)/cov-*.dat > $(2)/coverage.txt 2>&1 || \
  echo "FAIL $(1): coverage files not merged ($(2)/coverage.txt)"; \
touch $(2)/verdicts.txt; \
pass=$$(grep -c '^PASS' $(2)/verdicts.txt); \
for run in $(3) $(4); do \
  grep -q -E "^(PASS|FAIL) $${run%%:*} seed $${run##*:}( |$$)" $(2)/verdicts.txt || \
    echo "FAIL $$run on $(1): no verdict"; \
done; \
total=$$(( $(words $(3)) + $(words $(4)) )); \
echo "$(1) under Verilator: $$pass passed, $$(( total - pass )) failed"; \
[ $$pass -eq $$total ]
endef

.PHONY: tb-vlt-build tb2-vlt-build test-top-2r-vlt coverage

tb-vlt-build:
	$(call tb_vlt_build,$(TB_FILES),$(TB_VLT_BUILD))

tb2-vlt-build:
	$(call tb_vlt_build,$(TB2_FILES),$(TB2_VLT_BUILD))

test-top-vlt: tb-vlt-build
	@( $(call tb_vlt_list,$(TB_VLT_BUILD),$(TB_VLT_RUNS),$(TB_VLT_RAND_RUNS)) ) | \
	  xargs -P $(TB_JOBS) -L 1 bash -c "$$TB_VLT_ONE_SCRIPT" tb_vlt_one
	@$(call tb_vlt_count,$(TB_DUT),$(TB_VLT_BUILD),$(TB_VLT_RUNS),$(TB_VLT_RAND_RUNS))

test-top-2r-vlt: tb2-vlt-build
	@( $(call tb_vlt_list,$(TB2_VLT_BUILD),$(TB2_VLT_RUNS),$(TB2_VLT_RAND_RUNS)) ) | \
	  xargs -P $(TB_JOBS) -L 1 bash -c "$$TB_VLT_ONE_SCRIPT" tb_vlt_one
	@$(call tb_vlt_count,$(TB2_DUT),$(TB2_VLT_BUILD),$(TB2_VLT_RUNS),$(TB2_VLT_RAND_RUNS))

# Coverage of both tops: the two builds (in parallel under make -j), every
# run of both in one pool of TB_JOBS, then lines, branches and the cover
# points of the test plan by name. Failed runs fail the target, after the
# summary.
coverage: tb-vlt-build tb2-vlt-build
	@( $(call tb_vlt_list,$(TB_VLT_BUILD),$(TB_VLT_RUNS),$(TB_VLT_RAND_RUNS)) \
	   $(call tb_vlt_list,$(TB2_VLT_BUILD),$(TB2_VLT_RUNS),$(TB2_VLT_RAND_RUNS)) ) | \
	  xargs -P $(TB_JOBS) -L 1 bash -c "$$TB_VLT_ONE_SCRIPT" tb_vlt_one
	@runs=0; \
	( $(call tb_vlt_count,$(TB_DUT),$(TB_VLT_BUILD),$(TB_VLT_RUNS),$(TB_VLT_RAND_RUNS)) ) || runs=1; \
	( $(call tb_vlt_count,$(TB2_DUT),$(TB2_VLT_BUILD),$(TB2_VLT_RUNS),$(TB2_VLT_RAND_RUNS)) ) || runs=1; \
	python3 scripts/coverage_summary.py --goal 90 --plan doc/verification.rst \
	  $(TB_DUT)=$(TB_VLT_BUILD) $(TB2_DUT)=$(TB2_VLT_BUILD); summary=$$?; \
	[ $$runs -eq 0 ] && [ $$summary -eq 0 ]
