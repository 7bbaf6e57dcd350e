# BCH UNIT SUITE
# The harness clocks the unit and streams codewords itself, and only the
# unit starts in random state.
BCH_FILE_LIST ?= $(RTL_DIR)/build_default.f
bch_DUT := sm_bch
bch_VERILATOR_FLAGS := --timing

# The counts of sm_bch come from this suite alone, so it runs under
# Verilator with counting, and that run is also its verdict.
bch_SIM      := verilator
bch_COVERAGE := 1

$(eval $(call cocotb_suite,bch,$(BCH_FILE_LIST),sm_bch_tb,test_bch,dv/bch,,dv/bch/sm_bch_tb.sv))

# Assertion rewriting is kept to the test modules, because galois compiles
# functions that hold assert statements and the rewritten form does not compile.
$(BUILD)/bch/results.xml: export COCOTB_REWRITE_ASSERTION_FILES := test_*.py

.PHONY: bch-tables
bch-tables:
	$(PYTHON) dv/bch/gen_bch_tables.py
