# Datapath reference model self-test, in the simulator and in Verilator

MODEL_DIR := dv/tb/model
MODEL_BUILD := $(BUILD)/model
MODEL_FILES := $(MODEL_DIR)/model_selftest.f
MODEL_TOP := tb_model_selftest

.PHONY: test-model test-model-verilator

# The summary line must be there with no failure, so a run that stops early fails
test-model:
	mkdir -p $(MODEL_BUILD)
	$(call sim_run,$(MODEL_FILES),$(MODEL_TOP),$(SEED),) > $(MODEL_BUILD)/selftest.log 2>&1; \
	  status=$$?; tail -n 20 $(MODEL_BUILD)/selftest.log; \
	  test $$status -eq 0 && grep -q '^[0-9]* passed, 0 failed' $(MODEL_BUILD)/selftest.log

test-model-verilator:
	mkdir -p $(MODEL_BUILD)/verilator
	verilator --binary --timing -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL \
	  -f $(MODEL_FILES) --top-module $(MODEL_TOP) -Mdir $(MODEL_BUILD)/verilator -o selftest \
	  > $(MODEL_BUILD)/verilator_build.log 2>&1 || { tail -n 40 $(MODEL_BUILD)/verilator_build.log; exit 1; }
	$(MODEL_BUILD)/verilator/selftest +verilator+seed+$(SEED) > $(MODEL_BUILD)/verilator_selftest.log 2>&1; \
	  status=$$?; tail -n 5 $(MODEL_BUILD)/verilator_selftest.log; \
	  test $$status -eq 0 && grep -q '^[0-9]* passed, 0 failed' $(MODEL_BUILD)/verilator_selftest.log
