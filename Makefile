# Ouessant-RC build entry points
SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
TOPS := ous_1r ous_2r
DET_TOPS := ous_det

include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang elab test synth clean

all: lint test elab

# Lint: Verilator -Wall and slang on every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@for top in $(TOPS) $(DET_TOPS); do \
	  echo "verilator -Wall $$top"; \
	  verilator --lint-only -Wall --top-module $$top rtl/lint/waivers.vlt -f rtl/$$top.f || exit 1; \
	done

lint-slang:
	@for top in $(TOPS) $(DET_TOPS); do \
	  echo "slang $$top"; \
	  slang --std 1364-2005 --top $$top -f rtl/$$top.f -q || exit 1; \
	done

# Compile only, warnings allowed: tells a mutant that does not build
.PHONY: compile
COMPILE_TOPS ?= $(TOPS) $(DET_TOPS)
compile:
	@for top in $(COMPILE_TOPS); do \
	  verilator --lint-only -Wno-fatal --top-module $$top -f rtl/$$top.f > /dev/null || exit 1; \
	done

# Elaboration by synthesis: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(TOPS) $(DET_TOPS); do \
	  echo "elab $$top"; \
	  if ! $(call elab_run,rtl/$$top.f,$$top,$(BUILD)/elab/$$top.log); then \
	    cat $(BUILD)/elab/$$top.log; exit 1; \
	  fi; \
	done

# Synthesis and timing of the full-size design at the slow corner
.PHONY: synth-det
synth: synth-det
	@for top in $(TOPS); do \
	  $(call synth_run,rtl/$$top.f,$$top,syn/ous.sdc,$(BUILD)/synth/$$top) OUS_MACROS SYNTHESIS || exit 1; \
	done

# The detector alone, on its own constraints
synth-det:
	@for top in $(DET_TOPS); do \
	  $(call synth_run,rtl/$$top.f,$$top,syn/ous_det.sdc,$(BUILD)/synth/$$top) OUS_MACROS SYNTHESIS || exit 1; \
	done

# Layout and equivalence of each top, outside CI. A top is laid out again
# only when its sources, constraints or settings change. The results table
# goes to pnr/results.rst under the build folder.
PNR_TOPS ?= $(TOPS)
PNR_DIR := $(BUILD)/pnr
PNR_INPUTS := $(wildcard rtl/*.v rtl/*.f rtl/include/*) syn/ous.sdc $(wildcard pnr/*) $(PNR_TOOL_FILES)

.PHONY: pnr
pnr: $(foreach top,$(PNR_TOPS),$(PNR_DIR)/$(top)/equivalent.ok)
	@status=0; \
	python3 scripts/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_TOPS)) > $(PNR_DIR)/results.rst || status=$$?; \
	cat $(PNR_DIR)/results.rst; \
	exit $$status

$(PNR_DIR)/%/layout.ok: $(PNR_INPUTS)
	$(call pnr_run,$*,pnr/config.mk,$(PNR_DIR)/$*)
	touch $@

$(PNR_DIR)/%/equivalent.ok: $(PNR_DIR)/%/layout.ok $(EQ_TOOL_FILES)
	$(call equiv_run,$*,$(PNR_DIR)/$*)
	touch $@

.PRECIOUS: $(PNR_DIR)/%/layout.ok

# One layout at a time, also under make -j: each waits for the one before it
pnr_after = $(if $(word 2,$(1)),$(eval $(word 2,$(1)): | $(word 1,$(1)))$(call pnr_after,$(wordlist 2,$(words $(1)),$(1))))
$(call pnr_after,$(PNR_TOPS:%=$(PNR_DIR)/%/layout.ok))

# One unit alone, for its size: make synth-unit UNIT=ous_fse
UNIT ?= ous_fse

.PHONY: synth-unit
synth-unit:
	@$(call synth_run,rtl/ous_1r.f,$(UNIT),syn/ous.sdc,$(BUILD)/synth/$(UNIT))

# Unit, model and top-level tests
include dv/unit/itp/itp.mk
include dv/unit/pck/pck.mk
include dv/unit/acq/acq.mk
include dv/tb/model/model.mk
include dv/tb/tb.mk
include dv/det/tb/det.mk
include dv/tb/targets/targets.mk
include formal/pck/formal.mk
include formal/formal.mk
include dv/model/loop.mk
include dv/det/model/det_model.mk

test: test-itp test-pck test-acq test-model test-top test-top-2r targets targets-2r formal

clean:
	rm -rf $(BUILD)

# Everything CI runs, with one closing count, the longest first
CI_TARGETS := mutants coverage formal lint test-top test-top-2r targets-selftest targets targets-2r-acq \
	targets-2r test-itp test-acq test-pck elab test-model

.PHONY: ci
ci:
	@scripts/run_checks.sh $(CI_TARGETS)

# Deliberate test bugs: every row of dv/mutants/mutants.tsv, killed in a copy of
# the RTL or proved by its note's command, or some rows only: make mutants IDS=5,20
.PHONY: mutants mutants-find
mutants:
	@python3 scripts/mutants.py run $(if $(IDS),--ids $(IDS))

# The runs of each row's whole suite that fail on its mutant: make mutants-find IDS=10,11
mutants-find:
	@python3 scripts/mutants.py find --ids $(IDS)

# Equivalence proof of one mutant row against its module: make mutant-prove ID=n,
# with VALID=output to compare the other outputs only while that one is high,
# or START=output:bit UNDEFINED=outputs to let those outputs differ until the
# start bit first shows
.PHONY: mutant-prove
mutant-prove:
	@python3 scripts/mutant_prove.py $(ID) $(if $(VALID),--valid $(VALID)) \
	  $(if $(START),--start $(START) --undefined $(UNDEFINED)) $(if $(QUALIFY),--qualify $(QUALIFY)) $(if $(METHOD),--method $(METHOD)) $(PROVE_ARGS)

# RAM wrappers on the platform macros' simulation models
include dv/macro/macro.mk

CI_TARGETS += test-top-macro test-top-macro-2r twin-ctl
test: test-top-macro test-top-macro-2r

# Gate-level simulation of the synthesized tops, outside CI
include dv/gate/gate.mk

# Soft detector
include dv/det/unit/unit.mk
include dv/det/unit/ctl/ctl.mk
include dv/det/unit/eng/eng.mk
include dv/det/unit/in/in.mk
include dv/chain/chain.mk

# Deliberate test bugs of the detector, every row of its table, or the rows
# of some units only: make mutants-det DET_MUTANT_UNITS=ous_det_eng,ous_det_in
DET_MUTANT_TABLE := dv/mutants/det_mutants.tsv
DET_MUTANT_UNITS ?=

.PHONY: mutants-det
mutants-det:
	@python3 scripts/mutants.py --table $(DET_MUTANT_TABLE) --compile "compile COMPILE_TOPS=ous_det" \
	  run $(if $(DET_MUTANT_UNITS),--units $(DET_MUTANT_UNITS)) $(if $(IDS),--ids $(IDS))

# Equivalence proof of one detector row: make mutant-prove-det ID=n
.PHONY: mutant-prove-det
mutant-prove-det:
	@python3 scripts/mutant_prove.py --table $(DET_MUTANT_TABLE) $(ID) $(if $(VALID),--valid $(VALID)) \
	  $(if $(START),--start $(START) --undefined $(UNDEFINED)) $(if $(QUALIFY),--qualify $(QUALIFY)) $(if $(METHOD),--method $(METHOD)) $(PROVE_ARGS)

CI_TARGETS += test-det targets-det test-det-model test-det-eng test-det-in test-det-ctl mutants-det
test: test-det targets-det test-det-model test-det-eng test-det-in test-det-ctl
