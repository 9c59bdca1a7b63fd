# Gate-level runs of the synthesized ous_1r, outside CI

GATE_DIR := dv/gate
GATE_BUILD := $(BUILD)/gate
GATE_TOP := ous_1r
GATE_SYNTH := $(BUILD)/synth/$(GATE_TOP)
GATE_NETLIST := $(GATE_SYNTH)/$(GATE_TOP).v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
GATE_CELLS := $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(wildcard $(GATE_CELL_DIR)/empty.v)

# Top-level tests with data: a stall past the FIFO's depth, which writes the
# FIFO full, and random backpressure
GATE_RUNS := long_stall:12 backpressure:11
GATE_RESET_SEED := 1

# The netlist as make synth builds it, remade when the RTL changes
$(GATE_NETLIST): $(wildcard rtl/*.v rtl/*.f rtl/include/*) syn/ous.sdc
	@$(call synth_run,rtl/$(GATE_TOP).f,$(GATE_TOP),syn/ous.sdc,$(GATE_SYNTH)) OUS_MACROS SYNTHESIS

# One run: prints its verdict line. Arguments: name, seed, log, then the
# command.
define gate_one
name=$$1; seed=$$2; log=$$3; shift 3; \
"$$@" >$$log 2>&1; \
status=$$?; \
if [ $$status -eq 0 ] && grep -q "^PASS $$name seed $$seed" $$log && ! grep -q -E "^(ERROR|FAIL)" $$log; then \
  echo "PASS $$name seed $$seed"; \
else \
  echo "FAIL $$name seed $$seed ($$log)"; \
  grep -q -E "^(FAIL|ERROR)" $$log && grep -m 3 -E "^(FAIL|ERROR)" $$log | sed 's/^/    /' || tail -n 5 $$log | sed 's/^/    /'; \
fi
endef
export GATE_ONE_SCRIPT = $(gate_one)

.PHONY: gate

gate: $(GATE_NETLIST)
	@mkdir -p $(GATE_BUILD)
	@rm -f $(GATE_BUILD)/verdicts.txt
	@( if [ ! -s $(GATE_NETLIST) ] || ! grep -q "^module $(GATE_TOP)(" $(GATE_NETLIST); then \
	     echo "FAIL netlist: no module $(GATE_TOP) in $(GATE_NETLIST)"; exit 0; \
	   fi; \
	   for group in $(GATE_CELL_GROUPS) empty; do \
	     case " $(GATE_CELLS) " in \
	       *"/asap7sc7p5t_$${group}_RVT_"* | *"/$$group.v "*) ;; \
	       *) echo "FAIL cell models: none for $$group in $(GATE_CELL_DIR)"; exit 0 ;; \
	     esac; \
	   done; \
	   for run in $(GATE_RUNS); do \
	     test=$${run%%:*}; seed=$${run##*:}; \
	     bash -c "$$GATE_ONE_SCRIPT" gate_one $$test $$seed $(GATE_BUILD)/$$test-$$seed.log \
	       $(call gate_sim_run,$(GATE_DIR)/gate_tb.f,$(GATE_NETLIST),$(GATE_CELLS),$(TB_TOP),$$seed,+TEST=$$test +SEED=$$seed); \
	   done; \
	   bash -c "$$GATE_ONE_SCRIPT" gate_one reset_known $(GATE_RESET_SEED) $(GATE_BUILD)/reset_known.log \
	     $(call gate_sim_run,$(GATE_DIR)/gate_reset.f,$(GATE_NETLIST),$(GATE_CELLS),ous_gate_reset_tb,$(GATE_RESET_SEED),+SEED=$(GATE_RESET_SEED)) \
	) | tee $(GATE_BUILD)/verdicts.txt
	@pass=$$(grep -c '^PASS' $(GATE_BUILD)/verdicts.txt); fail=$$(grep -c '^FAIL' $(GATE_BUILD)/verdicts.txt); \
	  total=$$(( $(words $(GATE_RUNS)) + 1 )); \
	  missing=$$(( total - pass - fail )); [ $$missing -gt 0 ] || missing=0; \
	  fail=$$(( fail + missing )); \
	  echo "$$pass passed, $$fail failed"; \
	  [ $$fail -eq 0 ]
