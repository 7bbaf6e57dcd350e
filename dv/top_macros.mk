# SUITES ON THE MACRO MODELS
# A few top-level suites on the layout builds, whose large arrays are tiled
# from our simulation models of the platform's RAM macros. The reduced build
# maps register files only, so the min build's suite is there for the
# one-port RAMs of the chunk table. make test-macros runs them all. The two
# short ones also run in make test and make ci, so that an unknown reaching
# a checked handshake after reset fails CI.
MACRO_SUITES     := top_bringup top_io top_fail top_min
MACRO_CI_FOUR    := top_bringup top_min
MACRO_CI_SUITES  := $(SUITES)
MACRO_CI_RESULTS := $(SUITE_RESULTS)

$(foreach suite,$(MACRO_SUITES),$(eval $(suite)_macros_VERILATOR_FLAGS := --timing))
# The macros drive unknown read data where the platform's views do, so
# the suites run in four states from unknown registers, where an unknown
# read that reaches a control decision shows.
$(foreach suite,$(MACRO_SUITES),$(eval $(suite)_macros_STATES := four))
$(foreach suite,$(MACRO_SUITES),$(eval $(suite)_macros_DUT := sm_top))
$(foreach suite,$(MACRO_SUITES),$(eval $(suite)_macros_PLUSARGS := $(TOP_PLUSARGS_$($(suite)_BUILD))))
# Four-state runs are slower. The suites outside CI have two hours each,
# and the two in CI took 62 and 73 CPU seconds, so they keep the floor of
# 900 s.
$(foreach suite,$(MACRO_SUITES),$(eval $(suite)_macros_TIMEOUT := 7200))
$(foreach suite,$(MACRO_CI_FOUR),$(eval $(suite)_macros_TIMEOUT := 900))

$(foreach suite,$(MACRO_SUITES),$(eval \
  $(call cocotb_suite,$(suite)_macros,pnr/layout_$($(suite)_BUILD).f,sm_tb,$($(suite)_MODULES),$(TOP_PATH),,$(TOP_HARNESS))))

SUITES        := $(MACRO_CI_SUITES) $(addsuffix _macros,$(MACRO_CI_FOUR))
SUITE_RESULTS := $(MACRO_CI_RESULTS) $(foreach suite,$(MACRO_CI_FOUR),$(BUILD)/$(suite)_macros/results.xml)

.PHONY: test-macros
test-macros: $(foreach suite,$(MACRO_SUITES),$(BUILD)/$(suite)_macros/results.xml)
	$(PYTHON) dv/scripts/check_results.py $^
