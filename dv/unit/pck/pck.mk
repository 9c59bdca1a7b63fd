# Packer unit tests, lint and synthesis read-through

PCK_DIR := dv/unit/pck
PCK_BUILD := $(BUILD)/pck
PCK_FILES := $(PCK_DIR)/pck.f
PCK_TOP := tb_ous_pck
PCK_RTL := rtl/ous_ram_1r1w.v rtl/ous_pck_fifo.v rtl/ous_pck.v

# test:seed pairs, the second list from a random register state
PCK_RUNS := random:1 random:7 random:13 backpressure:2 backpressure:12 overflow:3 pending:4 \
	pending:14 dr6:5 dr6:15 zone:6 zone:16 reset:8 reset:9 reset:19 saturate:10 saturate:20 hole:24 hole:25
PCK_RAND_RUNS := random:21 reset:22 backpressure:23

.PHONY: test-pck lint-pck elab-pck

test-pck:
	@mkdir -p $(PCK_BUILD)
	@pass=0; fail=0; \
	for run in $(PCK_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(PCK_BUILD)/$$test-$$seed.log; \
	  if $(call sim_run,$(PCK_FILES),$(PCK_TOP),$$seed,+TEST=$$test) >$$log 2>&1 && \
	     grep -q "^TEST PASSED $$test" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed ($$log)"; \
	  fi; \
	done; \
	for run in $(PCK_RAND_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(PCK_BUILD)/$$test-$$seed-rand.log; \
	  if $(call sim_run_rand,$(PCK_FILES),$(PCK_TOP),$$seed,ous_pck,+TEST=$$test) >$$log 2>&1 && \
	     grep -q "^TEST PASSED $$test" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed, random start"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed, random start ($$log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Full size and the proof's size, then with the bound checker
lint-pck:
	verilator --lint-only -Wall -Irtl/include --top-module ous_pck $(PCK_RTL)
	verilator --lint-only -Wall -Irtl/include --top-module ous_pck -GLANES=4 -GFIFO_AW=2 \
	  -GPEND_W=2 $(PCK_RTL)
	slang --std 1364-2005 -Irtl/include --top ous_pck -q $(PCK_RTL)
	verilator --lint-only -Wall -Irtl/include --top-module ous_pck $(PCK_RTL) dv/sva/ous_pck_chk.sv
	slang -Irtl/include --top ous_pck -q $(PCK_RTL) dv/sva/ous_pck_chk.sv

elab-pck:
	@mkdir -p $(PCK_BUILD)
	@printf '%s\n' -Irtl/include $(PCK_RTL) >$(PCK_BUILD)/elab.f
	@if $(call elab_run,$(PCK_BUILD)/elab.f,ous_pck,$(PCK_BUILD)/elab.log); then \
	  echo "elab ous_pck clean"; \
	else \
	  cat $(PCK_BUILD)/elab.log; exit 1; \
	fi
