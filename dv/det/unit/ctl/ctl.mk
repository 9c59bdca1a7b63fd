# Detector control unit tests, lint and synthesis read-through

DET_CTL_DIR := dv/det/unit/ctl
DET_CTL_BUILD := $(BUILD)/det_ctl
DET_CTL_FILES := $(DET_CTL_DIR)/ctl.f
DET_CTL_TOP := tb_ous_det_ctl
DET_CTL_RTL := rtl/ous_ram_1p.v rtl/ous_det_prof.v rtl/ous_det_regs.v rtl/ous_det_ctl.v
DET_CTL_CYCLES ?= 3000

# test:seed pairs, the second list from a random register state
DET_CTL_RUNS := regs:1 random:1 random:7 timing:2 timing:12 short:3 short:13 reset:4 reset:14
DET_CTL_RAND_RUNS := random:21 reset:22 short:23

.PHONY: test-det-ctl lint-det-ctl elab-det-ctl

test-det-ctl:
	$(call det_unit_suite,$(DET_CTL_BUILD),$(DET_CTL_FILES),$(DET_CTL_TOP),ous_det_ctl,$(DET_CTL_RUNS),$(DET_CTL_RAND_RUNS),+CYCLES=$(DET_CTL_CYCLES))

lint-det-ctl:
	verilator --lint-only -Wall -Irtl/include --top-module ous_det_ctl rtl/lint/waivers.vlt \
	  $(DET_CTL_RTL)
	slang --std 1364-2005 -Irtl/include --top ous_det_ctl -q $(DET_CTL_RTL)
	verilator --lint-only -Wall -Irtl/include --top-module ous_det_ctl rtl/lint/waivers.vlt \
	  $(DET_CTL_RTL) dv/sva/ous_det_ctl_chk.sv
	slang -Irtl/include --top ous_det_ctl -q $(DET_CTL_RTL) dv/sva/ous_det_ctl_chk.sv

elab-det-ctl:
	@mkdir -p $(DET_CTL_BUILD)
	@printf '%s\n' -Irtl/include $(DET_CTL_RTL) >$(DET_CTL_BUILD)/elab.f
	@if $(call elab_run,$(DET_CTL_BUILD)/elab.f,ous_det_ctl,$(DET_CTL_BUILD)/elab.log); then \
	  echo "elab ous_det_ctl clean"; \
	else \
	  cat $(DET_CTL_BUILD)/elab.log; exit 1; \
	fi
