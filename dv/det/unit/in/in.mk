# Detector input unit tests, with the unit's bound checker

DET_IN_DIR := dv/det/unit/in
DET_IN_BUILD := $(BUILD)/det_in
DET_IN_FILES := $(DET_IN_DIR)/in.f
DET_IN_TOP := tb_ous_det_in
DET_IN_SECTORS ?= 150

# test:seed pairs, the second list from a random register state
DET_IN_RUNS := shapes:1 shapes:11 random:2 random:12 random:22 fullrate:3 fullrate:13 full:4 full:14 \
	busy:5 busy:15 reset:6 reset:16
DET_IN_RAND_RUNS := random:31 reset:32 shapes:33

.PHONY: test-det-in

test-det-in:
	@mkdir -p $(DET_IN_BUILD)
	@pass=0; fail=0; \
	for run in $(DET_IN_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(DET_IN_BUILD)/$$test-$$seed.log; \
	  if $(call sim_run,$(DET_IN_FILES),$(DET_IN_TOP),$$seed,+TEST=$$test +SECTORS=$(DET_IN_SECTORS)) \
	     >$$log 2>&1 && grep -q "^TEST PASSED $$test" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed ($$log)"; \
	  fi; \
	done; \
	for run in $(DET_IN_RAND_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(DET_IN_BUILD)/$$test-$$seed-rand.log; \
	  if $(call sim_run_rand,$(DET_IN_FILES),$(DET_IN_TOP),$$seed,ous_det_in,+TEST=$$test \
	       +SECTORS=$(DET_IN_SECTORS)) >$$log 2>&1 && grep -q "^TEST PASSED $$test" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed, random start"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed, random start ($$log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
