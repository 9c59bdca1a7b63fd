# Chained runs: ous_1r's stream into ous_det, sectors of the front end's channel

CHAIN_DIR := dv/chain
CHAIN_BUILD := $(BUILD)/chain
CHAIN_FILES := $(CHAIN_DIR)/chain.f
CHAIN_TOP := ous_chain_tb_top
CHAIN_PW50 ?= 200
CHAIN_SNR ?= 22
CHAIN_PROFILE := dv/tests/cases/chain_profile_pw200_snr22.txt

# Runs are test:seed. CI: a few sectors on fixed seeds, bit-exact in both
# blocks and the BER below a ceiling that only a broken chain reaches, and
# as many with the detector reset alone in every other sector
CHAIN_RUNS := chain:1 chain:2 det_reset_alone:1 det_reset_alone:2
CHAIN_SECTORS := 8
CHAIN_CEILING := 1e-2

# Outside CI: more sectors and seeds, for the BER figure
CHAIN_FULL_RUNS := chain:11 chain:12 chain:13 chain:14 chain:15 chain:16 chain:17 chain:18
CHAIN_FULL_SECTORS := 125

# Profile training, the procedure of the training guidance on the same zone
CHAIN_TRAIN_SEED := 101
CHAIN_TRAIN_SECTORS := 100

# One run: prints its verdict line and leaves a log. Arguments: test:seed,
# build folder, sectors, ceiling.
define chain_one
test=$${1%%:*}; seed=$${1##*:}; build=$$2; log=$$build/$$test-$$seed.log; \
$(call sim_run,$(CHAIN_FILES),$(CHAIN_TOP),$$seed,+TEST=$$test +SEED=$$seed +SECTORS=$$3 \
  +PW50=$(CHAIN_PW50) +SNR=$(CHAIN_SNR) +BER_LIMIT=$$4 +PROFILE=$(abspath $(CHAIN_PROFILE)) $(port_trace)) >$$log 2>&1; \
status=$$?; \
if [ $$status -eq 0 ] && grep -q "^PASS $$test seed $$seed" $$log; then \
  echo "PASS $$test seed $$seed"; \
else \
  echo "FAIL $$test seed $$seed ($$log)"; \
  grep -q -E "^(FAIL|ERROR)" $$log && grep -m 3 -E "^(FAIL|ERROR)" $$log | sed 's/^/    /' || tail -n 5 $$log | sed 's/^/    /'; \
fi
endef
export CHAIN_ONE_SCRIPT = $(chain_one)

# $(call chain_suite,BUILD,RUNS,SECTORS,CEILING): every run, the BER of
# each chain run, the sum over them, then one count; a run without a
# verdict fails
define chain_suite
	@mkdir -p $(1)
	@rm -f $(1)/verdicts.txt $(1)/*-*.log
	@test -r $(CHAIN_PROFILE) || { echo "FAIL chain: no profile $(CHAIN_PROFILE)"; exit 1; }
	@for run in $(2); do echo "$$run $(1) $(3) $(4)"; done | \
	  xargs -P $(TB_JOBS) -L 1 bash -c "$$CHAIN_ONE_SCRIPT" chain_one | tee $(1)/verdicts.txt
	@pass=$$(grep -c '^PASS' $(1)/verdicts.txt); total=$(words $(2)); counted=0; \
	  for run in $(2); do \
	    grep -q -E "^(PASS|FAIL) $${run%%:*} seed $${run##*:}( |$$)" $(1)/verdicts.txt || \
	      echo "FAIL $${run%%:*} seed $${run##*:}: no verdict"; \
	  done; \
	  grep -h '^MEASURE' $(1)/*-*.log 2>/dev/null; \
	  $(if $(filter chain:%,$(2)),python3 $(CHAIN_DIR)/ous_chain_ber.py $(1)/chain-*.log; counted=$$?;) \
	  echo "$$pass passed, $$(( total - pass )) failed"; \
	  [ $$pass -eq $$total ] && [ $$counted -eq 0 ]
endef

.PHONY: test-chain test-chain-full chain-profile

CI_TARGETS += test-chain
test: test-chain

test-chain:
	$(call chain_suite,$(CHAIN_BUILD),$(CHAIN_RUNS),$(CHAIN_SECTORS),$(CHAIN_CEILING))

test-chain-full:
	$(call chain_suite,$(CHAIN_BUILD)/full,$(CHAIN_FULL_RUNS),$(CHAIN_FULL_SECTORS),$(CHAIN_CEILING))

# Known-data sectors through the front end, then the profile case file
chain-profile:
	@mkdir -p $(CHAIN_BUILD)/train
	@$(call sim_run,$(CHAIN_FILES),$(CHAIN_TOP),$(CHAIN_TRAIN_SEED),+TEST=chain_train \
	  +SEED=$(CHAIN_TRAIN_SEED) +SECTORS=$(CHAIN_TRAIN_SECTORS) +PW50=$(CHAIN_PW50) +SNR=$(CHAIN_SNR) \
	  +TRAIN_DUMP=$(abspath $(CHAIN_BUILD)/train/sectors.txt)) > $(CHAIN_BUILD)/train/train.log 2>&1; \
	  status=$$?; grep -q "^PASS chain_train seed $(CHAIN_TRAIN_SEED)" $(CHAIN_BUILD)/train/train.log && \
	  test $$status -eq 0 || { tail -n 5 $(CHAIN_BUILD)/train/train.log; \
	    echo "FAIL chain_train ($(CHAIN_BUILD)/train/train.log)"; exit 1; }
	@python3 $(CHAIN_DIR)/ous_chain_profile.py --dump $(CHAIN_BUILD)/train/sectors.txt --out $(CHAIN_PROFILE) \
	  --command "make chain-profile (training seed $(CHAIN_TRAIN_SEED), $(CHAIN_TRAIN_SECTORS) sectors)"
