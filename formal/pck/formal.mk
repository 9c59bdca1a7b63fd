# Packer proof: conservation, order, framing and drain at four lanes

FORMAL_PCK_BUILD := $(BUILD)/pck/formal
FORMAL_PCK_TASKS := order frame size drain reach

# Runs sby tasks $(1) in folder $(2) and counts the tasks that pass
define formal_pck_run
	@rm -rf $(2)
	@mkdir -p $(2)
	@cd formal/pck && sby -f --prefix $(abspath $(2))/pck pck.sby $(1) \
	  >$(abspath $(2))/sby.log 2>&1; \
	pass=0; fail=0; \
	for task in $(1); do \
	  status=$(abspath $(2))/pck_$$task/status; \
	  if [ -f $$status ] && [ "$$(cut -d' ' -f1 $$status)" = PASS ]; then \
	    pass=$$((pass + 1)); echo "pass $$task"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$task ($(2)/pck_$$task/logfile.txt)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endef

.PHONY: formal-pck formal-pck-prove

formal-pck:
	$(call formal_pck_run,$(FORMAL_PCK_TASKS),$(FORMAL_PCK_BUILD))

# Unbounded proof of the framing task, several minutes, outside CI
formal-pck-prove:
	$(call formal_pck_run,frame_prove,$(FORMAL_PCK_BUILD)-prove)
