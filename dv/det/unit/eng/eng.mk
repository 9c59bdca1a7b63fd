# Detector engine unit tests, with the engine's bound checker

DET_ENG_DIR := dv/det/unit/eng
DET_ENG_BUILD := $(BUILD)/det_eng
DET_ENG_FILES := $(DET_ENG_DIR)/eng.f
DET_ENG_TOP := tb_ous_det_eng
DET_ENG_WINDOWS ?= 160

# test:seed pairs, the second list from a random register state
DET_ENG_RUNS := random:1 random:2 random:3 lengths:4 lengths:14 stall:5 stall:15 sets:6 sets:16 reset:9 reset:19 \
	cancel:7 cancel:17 schedule:8 reset_any:10
DET_ENG_RAND_RUNS := random:21 stall:22 sets:23 schedule:24 reset:25 reset_any:26

# DET_ENG_TRACE=1 writes a port trace beside each run's log
DET_ENG_TRACE ?=
DET_ENG_TRACE_ARG = $(if $(DET_ENG_TRACE),+TRACE=$$log.trace)

.PHONY: test-det-eng

test-det-eng:
	$(call det_unit_suite,$(DET_ENG_BUILD),$(DET_ENG_FILES),$(DET_ENG_TOP),ous_det_eng,$(DET_ENG_RUNS),$(DET_ENG_RAND_RUNS),+WINDOWS=$(DET_ENG_WINDOWS) $(DET_ENG_TRACE_ARG))
