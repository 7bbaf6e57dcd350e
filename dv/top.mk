# TOP-LEVEL SUITES
# Every suite runs the harness sm_tb around sm_top. The default build has
# several suites so that they run in parallel under make -j.
TOP_HARNESS := dv/tb/sm_tb.sv
TOP_PATH    := dv dv/tests

TOP_DEFAULT_SUITES := top_bringup top_io top_traffic top_chunks top_media top_perf top_queues top_host \
                      top_powercut top_review \
                      top_fail top_fail_drops top_fail_die top_fail_load top_fail_reset top_record \
                      top_record_faults
TOP_DEFAULT_SUITES += top_plane top_plane_fail top_plane_perf
TOP_DEFAULT_SUITES += top_copy top_copy_load top_copy_credit top_copy_paths top_copy_pages
TOP_DEFAULT_SUITES += top_kills
TOP_DEFAULT_SUITES += top_irq_quick
TOP_DEFAULT_SUITES += top_admin_quick
TOP_DEFAULT_SUITES += top_logs top_smart top_notes top_aer top_aer_smart top_abort
TOP_DEFAULT_SUITES += top_irq top_irq_mask top_irq_time
TOP_DEFAULT_SUITES += top_offline top_rates
TOP_DEFAULT_SUITES += top_chan_limits
TOP_DEFAULT_SUITES += top_ports

# SUITES IN PARTS
# A long suite hands some of its tests to a part, a suite of its own over the
# same test modules, so that make -j runs the two side by side. Each part
# names the suite it came from and its tests.
TOP_PARTS := top_copy_more top_kills_more top_plane_fail_more top_offline_more top_abort_more top_record_more

top_copy_more_FROM        := top_copy
top_copy_more_TESTS       := CopyAndResetOfSource CopySourceReleasedWhileCopied CopyDisableUnderTraffic
top_kills_more_FROM       := top_kills
top_kills_more_TESTS      := HostBackpressure ProgramBehindQueuedReads
top_plane_fail_more_FROM  := top_plane_fail
top_plane_fail_more_TESTS := DisableDuringPairProgram RandomPairTraffic
top_offline_more_FROM     := top_offline
top_offline_more_TESTS    := RecordEraseFails PairProgramTimeout QueuedEraseTimeout RebuildTimeoutAfterOpenChunks \
                             EventAfterReadBehindRing MarkOfReadBehindWrappedRing
top_abort_more_FROM       := top_abort
top_abort_more_TESTS      := AbortsInReadTraffic
top_record_more_FROM      := top_record
top_record_more_TESTS     := ShutdownPaddingAcrossReset DisableDuringShutdownDrain RecordsUnderLoad

TOP_DEFAULT_SUITES += $(TOP_PARTS)
$(foreach part,$(TOP_PARTS),$(eval $(part)_MODULES = $$($($(part)_FROM)_MODULES)))

TOP_BUILD_SUITES   := top_min top_max top_q3
TOP_SUITES         := $(TOP_DEFAULT_SUITES) $(TOP_BUILD_SUITES)

top_bringup_MODULES  := test_bringup
top_io_MODULES       := test_io
top_traffic_MODULES  := test_traffic
top_chunks_MODULES   := test_chunks
top_media_MODULES    := test_media test_failures
top_perf_MODULES     := test_perf
top_queues_MODULES   := test_queues
top_host_MODULES     := test_host
top_powercut_MODULES := test_powercut
top_review_MODULES   := test_review
top_fail_MODULES     := test_fail_paths
top_fail_drops_MODULES := test_fail_drops test_window_reuse
top_fail_die_MODULES := test_fail_die test_busy_limit
top_fail_load_MODULES := test_fail_load
top_fail_reset_MODULES := test_fail_reset
top_record_MODULES   := test_record test_shutdown_drain test_shutdown_timeout test_record_load
top_record_faults_MODULES := test_record_faults
top_plane_MODULES    := test_plane
top_plane_fail_MODULES := test_plane_fail
top_plane_perf_MODULES := test_plane_perf
top_copy_MODULES     := test_copy
top_copy_load_MODULES := test_copy_load
top_copy_credit_MODULES := test_copy_credit
top_copy_paths_MODULES := test_copy_paths
top_copy_pages_MODULES := test_copy_pages
top_kills_MODULES    := test_mutant_kills
top_irq_quick_MODULES := test_irq_quick
top_admin_quick_MODULES := test_admin_quick
top_logs_MODULES     := test_logs
top_smart_MODULES    := test_smart
top_notes_MODULES    := test_notes
top_aer_MODULES      := test_aer
top_aer_smart_MODULES := test_aer_smart
top_abort_MODULES    := test_abort
top_irq_MODULES      := test_irq test_irq_exact
top_irq_mask_MODULES := test_irq_mask test_irq_burst
top_irq_time_MODULES := test_irq_time
top_offline_MODULES  := test_offline test_rebuild_open test_note_events
top_chan_limits_MODULES := test_chan_settings test_stuck_record
top_rates_MODULES    := test_rates
top_ports_MODULES    := test_ports
top_min_MODULES      := test_builds test_arbitration
top_max_MODULES      := test_builds
top_q3_MODULES       := test_builds test_queue_errors test_queue_limits

# Suites that measure a target run on the default build. So does the offline
# suite, whose records name chunks above 63 and whose rebuild timeout covers
# the whole table of a die, while its part takes the tests that need neither.
# The others run on the reduced build, whose dies have 64 chunks. Its rebuild
# after rst_n takes about 11,600 cycles instead of 154,000, and a cycle takes
# about half the CPU time.
TOP_FULL_SUITES := top_perf top_fail_load top_offline top_rates

$(foreach suite,$(TOP_DEFAULT_SUITES),$(eval $(suite)_BUILD := $(if $(filter $(suite),$(TOP_FULL_SUITES)),default,reduced)))
top_min_BUILD := min
top_max_BUILD := max
top_q3_BUILD  := q3

# The max build runs with the reduced build's 64 chunks per parallel unit,
# since its rebuild of 128 dies of 1,024 chunks took most of an hour. The
# sweep is over channels, dies and queue pairs, and the rebuild of the full
# table is tested on the default build.
top_max_DEFINES := SM_CHUNKS_PER_PU=64

# SIMULATORS
# The suites of the reduced build run under Verilator with counting, which
# gives their verdict and their line and branch counts in one run, and all
# of them share one model. The default-build suites and the build sweeps
# would each need a Verilator model of their own, so they stay on the
# default simulator, which builds none (see tools/README.rst).
$(foreach suite,$(TOP_DEFAULT_SUITES),$(if $(filter reduced,$($(suite)_BUILD)),\
  $(eval $(suite)_SIM := verilator)$(eval $(suite)_COVERAGE := 1)))

# The testbench reads the build from plusargs and checks them against the
# port widths.
TOP_PLUSARGS_default := +channels=8 +dies=4 +io_queues=16 +chunks=1024
TOP_PLUSARGS_reduced := +channels=8 +dies=4 +io_queues=16 +chunks=64
TOP_PLUSARGS_min     := +channels=2 +dies=1 +io_queues=2 +chunks=1024
TOP_PLUSARGS_max     := +channels=16 +dies=8 +io_queues=64 +chunks=64
TOP_PLUSARGS_q3      := +channels=2 +dies=1 +io_queues=3 +chunks=1024

# The harness makes its own clock with a delay, which Verilator needs
# timing support for. Every suite
# of one build shares its Verilator model, so the flags are set before the
# suites are.
$(foreach suite,$(TOP_SUITES),$(eval $(suite)_VERILATOR_FLAGS := --timing))

$(foreach suite,$(TOP_SUITES),$(eval \
  $(call cocotb_suite,$(suite),$(RTL_DIR)/build_$($(suite)_BUILD).f,sm_tb,$($(suite)_MODULES),$(TOP_PATH),$($(suite)_DEFINES),$(TOP_HARNESS))))

# A part runs the tests that its filter picks from the modules of the suite
# it came from, and that suite runs the others. A filter given on the command
# line replaces both.
top_test_names = \.($(call sim_join,$(1),|))\Z
$(foreach part,$(TOP_PARTS),$(eval \
  $(BUILD)/$(part)/results.xml: TEST_FILTER = $(call top_test_names,$($(part)_TESTS))))
$(foreach suite,$(sort $(foreach part,$(TOP_PARTS),$($(part)_FROM))),$(eval \
  $(BUILD)/$(suite)/results.xml: TEST_FILTER = ^(?!.*$(call top_test_names,$(foreach part,$(TOP_PARTS),$(if \
    $(filter $(suite),$($(part)_FROM)),$($(part)_TESTS)))))))

# The max build leaves out the copy after rst_n, whose four-state run is on
# the min build. A cycle of the max build takes about six times as long, so
# the test took 129 CPU seconds there against 32 on the min build.
$(BUILD)/top_max/results.xml: TEST_FILTER = ^(?!.*$(call top_test_names,CopyFirstFromUnwrittenSource))

$(foreach suite,$(TOP_SUITES),$(eval $(suite)_DUT := sm_top))
$(foreach suite,$(TOP_SUITES),$(eval $(suite)_PLUSARGS := $(TOP_PLUSARGS_$($(suite)_BUILD))))

# TIME LIMITS
# A suite's limit is at least four times its CPU time on the simulator,
# which is about its wall time on a two-core machine under make -j2, and
# never under 900 s. The suites listed took 50 to 205 CPU seconds on the
# reduced build. The limits below come from the CPU or wall time of loaded
# runs, and the other suites keep 2,400 s. Under Verilator a limit covers
# the run alone, since the model is built before it, and each suite's CPU
# time there was at most 1.5 times its time on the default simulator (the
# longest, top_review, took 574 CPU seconds).
TOP_MEASURED_SUITES := top_admin_quick top_logs top_irq_quick top_irq_mask top_bringup top_aer top_aer_smart \
                       top_smart top_irq_time top_abort top_notes top_fail_reset top_powercut top_offline_more

$(foreach suite,$(TOP_SUITES),$(eval $(suite)_TIMEOUT := 2400))
$(foreach suite,$(TOP_MEASURED_SUITES),$(eval $(suite)_TIMEOUT := 900))
top_media_TIMEOUT         := 1200
top_host_TIMEOUT          := 1200
top_io_TIMEOUT            := 1500
top_record_faults_TIMEOUT := 1500
top_chunks_TIMEOUT        := 1800
top_copy_TIMEOUT          := 3000
top_record_TIMEOUT        := 3000
top_plane_perf_TIMEOUT    := 3000
top_rates_TIMEOUT         := 3000
top_copy_credit_TIMEOUT   := 3600
top_review_TIMEOUT        := 3600
top_offline_TIMEOUT       := 3600
top_fail_load_TIMEOUT     := 3600

# The max build simulates 128 dies. With 64 chunks a unit it took 133 CPU
# seconds (447 s of wall time on a machine loaded threefold).
top_max_TIMEOUT           := 900

.PHONY: test-top
test-top: $$(call ci_order,$(foreach suite,$(TOP_SUITES),$(BUILD)/$(suite)/results.xml))
	$(PYTHON) dv/scripts/check_results.py $^
