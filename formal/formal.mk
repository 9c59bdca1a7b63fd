# Every proof of the block: the packer's tasks, the coast invariant of the
# NCO, the zone banks and staging of ous_ctl, and the output FIFO.
# Each entry is folder:task (no task for a file without tasks), and the
# proof file is formal/<folder>/<folder>.sby.

FORMAL_BUILD := $(BUILD)/formal
FORMAL_LIMIT ?= 900
FORMAL_PROOFS := $(addprefix pck:,$(FORMAL_PCK_TASKS)) nco: ctl:bank ctl:stage fifo:

.PHONY: formal

# A proof counts only with status PASS. A failed, undecided or timed-out
# proof, or one whose status file is missing, fails.
formal:
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@pass=0; fail=0; \
	for proof in $(FORMAL_PROOFS); do \
	  folder=$${proof%%:*}; task=$${proof#*:}; \
	  name=$$folder$${task:+_$$task}; out=$(abspath $(FORMAL_BUILD))/$$folder; \
	  start=$$(date +%s); \
	  ( cd formal/$$folder && timeout $(FORMAL_LIMIT) sby -f --prefix $$out $$folder.sby $$task ) \
	    > $(FORMAL_BUILD)/$$name.log 2>&1; \
	  took=$$(( $$(date +%s) - start )); \
	  status=$(FORMAL_BUILD)/$$name/status; \
	  if [ -f $$status ] && [ "$$(cut -d' ' -f1 $$status)" = PASS ]; then \
	    pass=$$((pass + 1)); echo "pass $$name ($${took}s)"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$name ($${took}s, $(FORMAL_BUILD)/$$name.log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
