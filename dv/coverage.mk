# COVERAGE
# A suite with <suite>_COVERAGE=1 runs under Verilator with line and branch
# counting, so its run in make test gives both its verdict and its counts,
# and no suite runs twice. The cover points of the test plan come from every
# top-level suite, on whichever simulator ran it. The unit testbenches sample
# none.
COVERAGE_SUITES = $(foreach suite,$(SUITES),$(if $(filter 1,$($(suite)_COVERAGE)),$(suite)))
COVERAGE_POINTS = $(filter-out $(COVERAGE_SUITES),$(filter $(TOP_SUITES),$(SUITES)))

# Public signals and counted files of the top-level model
sm_tb_VERILATOR_CONFIG := dv/tb/sm_tb.vlt

coverage_results = $(addprefix $(BUILD)/,$(addsuffix /results.xml,$(COVERAGE_SUITES)))
coverage_points  = $(addprefix $(BUILD)/,$(addsuffix /results.xml,$(COVERAGE_POINTS)))

.PHONY: coverage

# The verdicts of the suites are make test's. A suite that does not finish
# leaves its counts missing, and the report then fails.
coverage: $$(SUITE_RESULTS)
	@mkdir -p $(BUILD)/coverage; \
	status=0; \
	$(TIMED) $(BUILD)/coverage/report.time $(PYTHON) dv/scripts/coverage_report.py --missed $(BUILD)/coverage/missed.txt \
	  $(dir $(coverage_results)) --points $(dir $(coverage_points)) >$(BUILD)/coverage/report.txt || status=1; \
	cat $(BUILD)/coverage/report.txt; \
	exit $$status
