# One suite of a detector unit bench, each run judged by its exit status
# and its TEST PASSED line:
# $(call det_unit_suite,BUILD,FILES,TOP,DUT,RUNS,RAND_RUNS,PLUSARGS)
define det_unit_suite
	@mkdir -p $(1)
	@pass=0; fail=0; \
	for run in $(5); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(1)/$$test-$$seed.log; \
	  if $(call sim_run,$(2),$(3),$$seed,+TEST=$$test $(7)) \
	     >$$log 2>&1 && grep -q "^TEST PASSED $$test" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed ($$log)"; \
	  fi; \
	done; \
	for run in $(6); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(1)/$$test-$$seed-rand.log; \
	  if $(call sim_run_rand,$(2),$(3),$$seed,$(4),+TEST=$$test $(7)) \
	     >$$log 2>&1 && grep -q "^TEST PASSED $$test" $$log; then \
	    pass=$$((pass + 1)); echo "pass $$test seed $$seed, random start"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$test seed $$seed, random start ($$log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endef
