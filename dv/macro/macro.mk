# Top-level tests with the RAM wrappers on the platform macros' models

MACRO_DIR := dv/macro
MACRO_BUILD := $(BUILD)/tb_macro

# A few tests in CI: zone table by APB and by the copy, a full and a stalled
# output FIFO, reset in traffic and a random start state
MACRO_RUNS := regs:1 copy_edges:19 backpressure:11 long_stall:12 reset_mid:14 random:17
MACRO_RAND_RUNS := random_init:31
MACRO2_RUNS := offsets:41 random_2r:47

.PHONY: test-top-macro test-top-macro-2r test-top-macro-all test-top-macro-2r-all

test-top-macro:
	$(call tb_suite,$(MACRO_DIR)/tb_macro.f,$(MACRO_BUILD),$(TB_DUT),$(MACRO_RUNS),$(MACRO_RAND_RUNS))

test-top-macro-2r:
	$(call tb_suite,$(MACRO_DIR)/tb_2r_macro.f,$(MACRO_BUILD)/2r,$(TB2_DUT),$(MACRO2_RUNS),)

# The runs of test-top and of test-top-2r, outside CI
test-top-macro-all:
	$(call tb_suite,$(MACRO_DIR)/tb_macro.f,$(MACRO_BUILD)/all,$(TB_DUT),$(TB_RUNS),$(TB_RAND_RUNS))

test-top-macro-2r-all:
	$(call tb_suite,$(MACRO_DIR)/tb_2r_macro.f,$(MACRO_BUILD)/all_2r,$(TB2_DUT),$(TB2_RUNS),$(TB2_RAND_RUNS))
