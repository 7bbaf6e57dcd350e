# MORE TOP-LEVEL SUITES
# Rates of the host port, and the bins of the test plan's cover points that
# no functional suite needs on its way. The suites run on the reduced build,
# and their limits are at least four times their CPU time on the simulator.
TOP_MORE_SUITES := top_host_rates top_cover

top_host_rates_MODULES := test_host_rates
top_host_rates_TIMEOUT := 900
top_cover_MODULES      := test_cover
top_cover_TIMEOUT      := 1800

$(foreach suite,$(TOP_MORE_SUITES),$(eval $(suite)_BUILD := reduced))
$(foreach suite,$(TOP_MORE_SUITES),$(eval $(suite)_VERILATOR_FLAGS := --timing))
$(foreach suite,$(TOP_MORE_SUITES),$(eval $(suite)_SIM := verilator))
$(foreach suite,$(TOP_MORE_SUITES),$(eval $(suite)_COVERAGE := 1))
$(foreach suite,$(TOP_MORE_SUITES),$(eval $(suite)_DUT := sm_top))
$(foreach suite,$(TOP_MORE_SUITES),$(eval $(suite)_PLUSARGS := $(TOP_PLUSARGS_reduced)))

$(foreach suite,$(TOP_MORE_SUITES),$(eval \
  $(call cocotb_suite,$(suite),$(RTL_DIR)/build_reduced.f,sm_tb,$($(suite)_MODULES),$(TOP_PATH),,$(TOP_HARNESS))))

TOP_SUITES += $(TOP_MORE_SUITES)
