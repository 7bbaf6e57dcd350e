# COVERAGE
# Line and branch counts come from Verilator runs of the suites. By default
# the target runs every suite again under Verilator in a build folder of its
# own. With COVERAGE_OWN_RUNS=0 it reads the suites of make test instead,
# which must then run with SIM=verilator SIM_COVERAGE=1.
COVERAGE_BUILD    ?= $(BUILD)/coverage
COVERAGE_OWN_RUNS ?= 1
COVERAGE_TIMEOUT  ?= 3600
# The unit testbenches and the top-level suites below run under counting.
# Their model builds and runs must fit in about 40 CPU minutes, a fifth of
# CI, so the top-level suites were picked for the most lines and branches
# per CPU second on a loaded machine (CPU seconds in parentheses): the three
# builds with the unit runs (1,390), top_bringup (about 85),
# top_admin_quick (36), top_media (207), top_queues (245) and top_logs (51).
# top_io (about 360) and top_chunks (315) each added at most 0.4% and were
# left out. The cover points of the test plan come from the test runs of
# every other suite, on whichever simulator ran them.
COVERAGE_TOP_SUITES ?= top_bringup top_admin_quick top_media top_queues top_logs
COVERAGE_SUITES     ?= bch wbuf $(COVERAGE_TOP_SUITES)
COVERAGE_POINTS     ?= $(filter-out $(COVERAGE_SUITES),$(SUITES))

# Public signals and counted files of the top-level model
sm_tb_VERILATOR_CONFIG := dv/tb/sm_tb.vlt

ifeq ($(COVERAGE_OWN_RUNS),1)
coverage_from = $(COVERAGE_BUILD)
else
coverage_from = $(BUILD)
endif

coverage_results = $(addprefix $(coverage_from)/,$(addsuffix /results.xml,$(COVERAGE_SUITES)))
coverage_points  = $(addprefix $(BUILD)/,$(addsuffix /results.xml,$(COVERAGE_POINTS)))

.PHONY: coverage coverage-runs coverage-report

coverage: coverage-runs $(coverage_points)
	$(MAKE) --no-print-directory coverage-report

# A suite that fails or does not finish still leaves the others to run.
# The report then finds its results or its counts missing. Counting slows
# the runs down, so suites without a limit of their own get a longer one.
ifeq ($(COVERAGE_OWN_RUNS),1)
coverage-runs:
	-$(MAKE) --no-print-directory -k BUILD=$(COVERAGE_BUILD) SIM=verilator SIM_COVERAGE=1 \
	  SIM_TIMEOUT=$(COVERAGE_TIMEOUT) $(coverage_results)
else
coverage-runs: test
endif

coverage-report:
	@mkdir -p $(coverage_from); \
	status=0; \
	$(PYTHON) dv/scripts/check_results.py $(coverage_results) || status=1; \
	$(PYTHON) dv/scripts/coverage_report.py --missed $(coverage_from)/missed.txt \
	  $(dir $(coverage_results)) --points $(dir $(coverage_points)) >$(coverage_from)/report.txt || status=1; \
	cat $(coverage_from)/report.txt; \
	exit $$status
