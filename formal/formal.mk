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

# Each planted fault of formal/twins.tsv in a copy of the repository, run
# against its proof and against the bound checker that states the proof's
# property in simulation, outside CI: make formal-twins IDS=nco_hold
.PHONY: formal-twins
formal-twins:
	@python3 scripts/formal_twins.py $(if $(IDS),--ids $(IDS))

# ous_ctl alone under random pins, as the zone-bank and staging proofs leave
# them, with that proof's bound checker. The top-level tests never write
# the zone of a running sector, which the bank proof's first property needs.
TWIN_CTL_FILES := formal/twins/ctl_twin.f
TWIN_CTL_BUILD := $(BUILD)/twin_ctl
TWIN_CTL_SEEDS ?= 1 2 3

.PHONY: twin-ctl
twin-ctl:
	@mkdir -p $(TWIN_CTL_BUILD)
	@pass=0; fail=0; \
	for seed in $(TWIN_CTL_SEEDS); do \
	  log=$(TWIN_CTL_BUILD)/ctl_twin-$$seed.log; \
	  if $(call sim_run,$(TWIN_CTL_FILES),ous_ctl_twin_tb,$$seed,+SEED=$$seed) >$$log 2>&1 && \
	     grep -q "^PASS ctl_twin seed $$seed" $$log; then \
	    pass=$$((pass + 1)); echo "pass ctl_twin seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL ctl_twin seed $$seed ($$log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
