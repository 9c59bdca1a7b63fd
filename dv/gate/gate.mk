# Gate-level runs of the synthesized tops, outside CI

GATE_DIR := dv/gate
GATE_BUILD := $(BUILD)/gate
GATE_TOPS ?= ous_1r ous_2r
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
GATE_CELLS := $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(wildcard $(GATE_CELL_DIR)/empty.v)
GATE_RESET_SEED := 1

# Top-level tests with data. On ous_1r a stall past the FIFO's depth, which
# writes the FIFO full, and random backpressure. On ous_2r random sectors
# with reader offsets, amplitudes and joint taps of their own.
GATE_RUNS_ous_1r := long_stall:12 backpressure:11
GATE_RUNS_ous_2r := random_2r:47
GATE_FILES_ous_1r := $(GATE_DIR)/gate_tb.f
GATE_FILES_ous_2r := $(GATE_DIR)/gate_tb_2r.f
GATE_RESET_FILES_ous_1r := $(GATE_DIR)/gate_reset.f
GATE_RESET_FILES_ous_2r := $(GATE_DIR)/gate_reset_2r.f
GATE_RESET_RTL_FILES_ous_1r := $(GATE_DIR)/gate_reset_rtl.f
GATE_RESET_RTL_FILES_ous_2r := $(GATE_DIR)/gate_reset_rtl_2r.f

gate_netlist = $(BUILD)/synth/$(1)/$(1).v

# Each netlist as make synth builds it, remade when the RTL changes
define gate_synth_rule
$(call gate_netlist,$(1)): $(wildcard rtl/*.v rtl/*.f rtl/include/*) syn/ous.sdc
	@$$(call synth_run,rtl/$(1).f,$(1),syn/ous.sdc,$(BUILD)/synth/$(1)) OUS_MACROS SYNTHESIS
endef
$(foreach top,$(GATE_TOPS),$(eval $(call gate_synth_rule,$(top))))

# One run: prints its verdict line. Arguments: top, name, seed, log, then
# the command.
define gate_one
top=$$1; name=$$2; seed=$$3; log=$$4; shift 4; \
"$$@" >$$log 2>&1; \
status=$$?; \
if [ $$status -eq 0 ] && grep -q "^PASS $$name seed $$seed" $$log && ! grep -q -E "^(ERROR|FAIL)" $$log; then \
  echo "PASS $$top $$name seed $$seed"; \
else \
  echo "FAIL $$top $$name seed $$seed ($$log)"; \
  grep -q -E "^(FAIL|ERROR)" $$log && grep -m 3 -E "^(FAIL|ERROR)" $$log | sed 's/^/    /' || tail -n 5 $$log | sed 's/^/    /'; \
fi
endef
export GATE_ONE_SCRIPT = $(gate_one)

# The runs of one top, a missing netlist or group of cell models failing it
define gate_top
if [ ! -s $(call gate_netlist,$(1)) ] || ! grep -q "^module $(1)(" $(call gate_netlist,$(1)); then \
  echo "FAIL $(1) netlist: no module $(1) in $(call gate_netlist,$(1))"; \
else \
  mkdir -p $(GATE_BUILD)/$(1); \
  for run in $(GATE_RUNS_$(1)); do \
    test=$${run%%:*}; seed=$${run##*:}; \
    bash -c "$$GATE_ONE_SCRIPT" gate_one $(1) $$test $$seed $(GATE_BUILD)/$(1)/$$test-$$seed.log \
      $(call gate_sim_run,$(GATE_FILES_$(1)),$(call gate_netlist,$(1)),$(GATE_CELLS),$(TB_TOP),$$seed,+TEST=$$test +SEED=$$seed); \
  done; \
  bash -c "$$GATE_ONE_SCRIPT" gate_one $(1) reset_known $(GATE_RESET_SEED) $(GATE_BUILD)/$(1)/reset_known.log \
    $(call gate_sim_run,$(GATE_RESET_FILES_$(1)),$(call gate_netlist,$(1)),$(GATE_CELLS),ous_gate_reset_tb,$(GATE_RESET_SEED),+SEED=$(GATE_RESET_SEED)); \
fi;
endef

.PHONY: gate

gate: $(foreach top,$(GATE_TOPS),$(call gate_netlist,$(top)))
	@mkdir -p $(GATE_BUILD)
	@rm -f $(GATE_BUILD)/verdicts.txt
	@( for group in $(GATE_CELL_GROUPS) empty; do \
	     case " $(GATE_CELLS) " in \
	       *"/asap7sc7p5t_$${group}_RVT_"* | *"/$$group.v "*) ;; \
	       *) echo "FAIL cell models: none for $$group in $(GATE_CELL_DIR)"; exit 0 ;; \
	     esac; \
	   done; \
	   $(foreach top,$(GATE_TOPS),$(call gate_top,$(top))) \
	) | tee $(GATE_BUILD)/verdicts.txt
	@pass=$$(grep -c '^PASS' $(GATE_BUILD)/verdicts.txt); fail=$$(grep -c '^FAIL' $(GATE_BUILD)/verdicts.txt); \
	  total=$$(( $(foreach top,$(GATE_TOPS),$(words $(GATE_RUNS_$(top))) + 1 +) 0 )); \
	  missing=$$(( total - pass - fail )); [ $$missing -gt 0 ] || missing=0; \
	  fail=$$(( fail + missing )); \
	  echo "$$pass passed, $$fail failed"; \
	  [ $$fail -eq 0 ]

# The reset bench on the RTL of each top, which needs no netlist
.PHONY: gate-reset-rtl

gate-reset-rtl:
	@mkdir -p $(GATE_BUILD)/rtl
	@( $(foreach top,$(GATE_TOPS),bash -c "$$GATE_ONE_SCRIPT" gate_one $(top) reset_known $(GATE_RESET_SEED) \
	     $(GATE_BUILD)/rtl/$(top)-reset_known.log \
	     $(call sim_run,$(GATE_RESET_RTL_FILES_$(top)),ous_gate_reset_tb,$(GATE_RESET_SEED),+SEED=$(GATE_RESET_SEED));) \
	) | tee $(GATE_BUILD)/rtl/verdicts.txt
	@pass=$$(grep -c '^PASS' $(GATE_BUILD)/rtl/verdicts.txt); \
	  echo "$$pass passed, $$(( $(words $(GATE_TOPS)) - pass )) failed"; \
	  [ $$pass -eq $(words $(GATE_TOPS)) ]
