# Acquisition unit tests against the bit-true model

ACQ_DIR := dv/unit/acq
ACQ_BUILD := $(BUILD)/acq
ACQ_FILES := $(ACQ_DIR)/acq.f
ACQ_TOP := tb_ous_acq

# test:seed pairs; the random runs draw a new OSR, PW50, phase and offset per
# sector, and close runs change the zone between sectors a few beats apart
ACQ_RUNS := random:1 random:2 random:3 random:4 random:5 random:6 random:7 random:8 \
	sweep:9 hold:10 deadline:11 short:12 low_d:13 close:14 close:15 random:109
ACQ_RAND_RUNS := random:21

.PHONY: test-acq

test-acq:
	@mkdir -p $(ACQ_BUILD)
	@pass=0; fail=0; \
	for run in $(ACQ_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(ACQ_BUILD)/$$test-$$seed.log; \
	  if $(call sim_run,$(ACQ_FILES),$(ACQ_TOP),$$seed,+TEST=$$test +SEED=$$seed) >$$log 2>&1 && \
	     grep -q "^PASS acq $$test seed $$seed" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed ($$log)"; \
	    grep -m 3 "^ERROR" $$log | sed 's/^/    /'; \
	  fi; \
	done; \
	for run in $(ACQ_RAND_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(ACQ_BUILD)/$$test-$$seed-rand.log; \
	  if $(call sim_run_rand,$(ACQ_FILES),$(ACQ_TOP),$$seed,ous_acq,+TEST=$$test +SEED=$$seed) >$$log 2>&1 && \
	     grep -q "^PASS acq $$test seed $$seed" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed, random start"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed, random start ($$log)"; \
	    grep -m 3 "^ERROR" $$log | sed 's/^/    /'; \
	  fi; \
	done; \
	grep -h "^MEASURE" $(ACQ_BUILD)/sweep-*.log 2>/dev/null; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
