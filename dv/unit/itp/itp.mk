# Interpolator unit tests, lint and synthesis read-through

ITP_DIR := dv/unit/itp
ITP_BUILD := $(BUILD)/itp
ITP_FILES := $(ITP_DIR)/itp.f
ITP_TOP := tb_ous_itp
ITP_RTL := rtl/ous_itp.v rtl/ous_prefix_add.v rtl/ous_nco.v rtl/ous_itp_seq.v rtl/ous_itp_lane_dec.v \
	rtl/ous_itp_bank.v rtl/ous_farrow.v rtl/ous_itp_mu_table.v

# test:seed pairs, the second list from a random register state
ITP_RUNS := boundary:1 adj_rule:2 handoff:14 freq_lim:15 step_sat:3 seven:4 hold_track:5 epoch:6 start_hold:7 \
	reset:8 zone_err:9 random:11 random:12 random:13
ITP_RAND_RUNS := random:21 reset:22
# Two interpolator banks, reader offsets at 0
ITP_TWO_RUNS := random:31 boundary:32 handoff:33

.PHONY: test-itp lint-itp elab-itp

test-itp:
	@mkdir -p $(ITP_BUILD)
	@pass=0; fail=0; \
	for run in $(ITP_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(ITP_BUILD)/$$test-$$seed.log; \
	  if $(call sim_run,$(ITP_FILES),$(ITP_TOP),$$seed,+TEST=$$test) >$$log 2>&1 && \
	     grep -q "^itp: 1 passed, 0 failed" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed ($$log)"; \
	  fi; \
	done; \
	for run in $(ITP_RAND_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(ITP_BUILD)/$$test-$$seed-rand.log; \
	  if $(call sim_run_rand,$(ITP_FILES),$(ITP_TOP),$$seed,ous_itp,+TEST=$$test) >$$log 2>&1 && \
	     grep -q "^itp: 1 passed, 0 failed" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed, random start"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed, random start ($$log)"; \
	  fi; \
	done; \
	for run in $(ITP_TWO_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(ITP_BUILD)/$$test-$$seed-two.log; \
	  if $(call sim_run,$(ITP_FILES),$(ITP_TOP)_two,$$seed,+TEST=$$test) >$$log 2>&1 && \
	     grep -q "^itp: 1 passed, 0 failed" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed, two readers"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed, two readers ($$log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Both reader counts
lint-itp:
	verilator --lint-only -Wall -Irtl/include --top-module ous_itp $(ITP_RTL)
	verilator --lint-only -Wall -Irtl/include --top-module ous_itp -GREADERS=2 $(ITP_RTL)
	slang --std 1364-2005 -Irtl/include --top ous_itp -q $(ITP_RTL)

elab-itp:
	@mkdir -p $(ITP_BUILD)
	@printf '%s\n' -Irtl/include $(ITP_RTL) >$(ITP_BUILD)/elab.f
	@if $(call elab_run,$(ITP_BUILD)/elab.f,ous_itp,$(ITP_BUILD)/elab.log); then \
	  echo "elab ous_itp clean"; \
	else \
	  cat $(ITP_BUILD)/elab.log; exit 1; \
	fi
