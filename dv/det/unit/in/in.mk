# Detector input unit tests, with the unit's bound checker

DET_IN_DIR := dv/det/unit/in
DET_IN_BUILD := $(BUILD)/det_in
DET_IN_FILES := $(DET_IN_DIR)/in.f
DET_IN_TOP := tb_ous_det_in
DET_IN_SECTORS ?= 150

# test:seed pairs, the second list from a random register state
DET_IN_RUNS := shapes:1 shapes:11 random:2 random:12 random:22 fullrate:3 fullrate:13 full:4 full:14 \
	busy:5 busy:15 reset:6 reset:16
DET_IN_RAND_RUNS := random:31 reset:32 shapes:33

.PHONY: test-det-in

test-det-in:
	$(call det_unit_suite,$(DET_IN_BUILD),$(DET_IN_FILES),$(DET_IN_TOP),ous_det_in,$(DET_IN_RUNS),$(DET_IN_RAND_RUNS),+SECTORS=$(DET_IN_SECTORS))
