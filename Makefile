BUILD   ?= build
RTL_DIR ?= rtl
PYTHON  ?= python3
TOP     ?= sm_top
BUILDS  := default reduced min max q3

# Every run writes its CPU and wall seconds to a .time file beside its
# results, which make cpu-table lists.
TIMED = $(PYTHON) $(CURDIR)/dv/scripts/timed.py

.DEFAULT_GOAL := ci

.SECONDEXPANSION:

.PHONY: ci lint test model mutants format format-check clean cpu-table

# The Verilator models are built first, and every other job waits for them,
# because make started the suites whose model was still building only after
# all the rest, which put the longest suites at the end of a two-core run.
# The jobs then start longest first by the CPU seconds in dv/ci_seconds.txt.
# A job that the file does not list starts before the listed ones. The run
# ends with the count of passed and failed tests.
ci: $$(addsuffix /Vtop,$$(VERILATOR_KEYS)) .WAIT $$(call ci_order,$$(ci_jobs)) mutants coverage test formal elab lint
	@$(PYTHON) dv/scripts/check_results.py $(SUITE_RESULTS) | tail -n 1

# TOOL SETUP AND TEST FRAGMENTS
include tools/sim.mk
include tools/synth.mk
include tools/elab.mk
include tools/pnr.mk
include tools/gates.mk
include $(wildcard dv/*/*.mk dv/*.mk)

# JOB ORDER
CI_SECONDS := dv/ci_seconds.txt

ci_order = $(shell $(PYTHON) dv/scripts/ci_order.py --seconds $(CI_SECONDS) --build $(BUILD) --mutants $(MUTANT_DIR) $(1))
ci_jobs  = $(SUITE_RESULTS) $(call mutant_targets) $(addprefix formal-,$(FORMAL_NAMES)) \
           $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build)) elab

# LINT
# Waivers for Verilator stand in rtl/sm_lint.vlt, each with its reason.
# Casts sized by a parameter are needed in some builds and are the same
# width in others, so slang's useless-cast warning is off.
VERILATOR_LINT_FLAGS := --lint-only --quiet -Wall $(RTL_DIR)/sm_lint.vlt
SLANG_LINT_FLAGS     := -q --error-limit 0 -Wextra -Werror -Wno-useless-cast

lint_files = -F $(RTL_DIR)/build_$(1).f -F $(RTL_DIR)/sm_checkers.f

lint: $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build))

lint-verilator-%:
	$(TIMED) $(BUILD)/lint/verilator_$*.time verilator $(VERILATOR_LINT_FLAGS) --top-module $(TOP) $(call lint_files,$*)

lint-slang-%:
	$(TIMED) $(BUILD)/lint/slang_$*.time slang $(SLANG_LINT_FLAGS) --top $(TOP) $(call lint_files,$*)

# TESTS
# Every suite comes from a fragment under dv/. The summary fails on any
# failure that dv/known_failures.txt does not list, and when no test ran.
# The suites start longest first, as in make ci.
test: $$(call ci_order,$$(SUITE_RESULTS))
	$(PYTHON) dv/scripts/check_results.py $(SUITE_RESULTS)

# MODELS
# The verifiers need -mcx16 for their atomics. -march=native stays out,
# because gcc 12 miscompiles under it on some hosts. A model that needs more
# than five minutes must be cut down, so the run stops there.
MODELS        := $(wildcard model/*.m)
MODEL_CC      ?= cc
MODEL_FLAGS   := -O2 -mcx16
MODEL_TIMEOUT ?= 300

model: $(patsubst model/%.m,$(BUILD)/model/%.log,$(MODELS))
	@test -n "$(MODELS)" || { echo "model: no model/*.m"; exit 1; }

$(BUILD)/model/%.log: model/%.m
	@mkdir -p $(BUILD)/model
	rumur --output $(BUILD)/model/$*.c $<
	$(MODEL_CC) $(MODEL_FLAGS) -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* >$(BUILD)/model/$*.tmp 2>&1 || \
	  { tail -n 40 $(BUILD)/model/$*.tmp; exit 1; }
	@grep -q "No error found" $(BUILD)/model/$*.tmp || { tail -n 40 $(BUILD)/model/$*.tmp; exit 1; }
	@mv $(BUILD)/model/$*.tmp $@
	@echo "$*: $$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $@ | tail -n 1 | xargs)"

# MUTANTS
# Each mutant row and each clean run of a row's test is a target of its own,
# so the runs share make's job slots with the suites. The list comes longest
# first, and make starts prerequisites in that order.
MUTANT_TIMEOUT ?= 2400
MUTANT_DIR     := $(BUILD)/mutants

mutant_targets = $(shell $(PYTHON) dv/mutants/mutants.py targets --build $(MUTANT_DIR) $(MUTANT_IDS))

mutants: $$(call mutant_targets)
	$(PYTHON) dv/mutants/mutants.py summary --build $(MUTANT_DIR) $(MUTANT_IDS)

# Every row runs on a changed copy of the RTL, so the runs take the default
# simulator, which builds no model, whatever simulator the suite takes.
$(MUTANT_DIR)/%/outcome.json: export SIM = $(SIM_DEFAULT)

$(MUTANT_DIR)/baseline/%/outcome.json: FORCE
	@$(TIMED) $(@D)/run.time $(PYTHON) dv/mutants/mutants.py clean --build $(MUTANT_DIR) --timeout $(MUTANT_TIMEOUT) $*

$(MUTANT_DIR)/%/outcome.json: FORCE
	@$(TIMED) $(@D)/run.time $(PYTHON) dv/mutants/mutants.py row --build $(MUTANT_DIR) --timeout $(MUTANT_TIMEOUT) $*

# FORMAL
# Each harness in formal/ is linted at the small build its proofs use, with
# and without the progress variant, then every task of its .sby must end
# PASS. A failed or undecided proof, an unreached cover or a tool error fails
# the target. The sources of a proof are the ones its .sby copies.
FORMAL_NAMES   := $(patsubst formal/%.sby,%,$(wildcard formal/*.sby))
FORMAL_DEFINES := -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2

formal_sources = $(abspath $(addprefix formal/,$(shell awk '/^\[files\]/ {f = 1; next} /^\[/ {f = 0} f && NF' formal/$(1).sby)))
formal_lint    = $(TIMED) $(BUILD)/formal/$(1)_$(3)_verilator.time \
                   verilator $(VERILATOR_LINT_FLAGS) formal/formal_lint.vlt $(FORMAL_DEFINES) $(2) \
                   --top-module $(1)_formal $(call formal_sources,$(1)) && \
                 $(TIMED) $(BUILD)/formal/$(1)_$(3)_slang.time slang $(SLANG_LINT_FLAGS) $(FORMAL_DEFINES) $(2) --top $(1)_formal $(call formal_sources,$(1))
formal_log     = $(abspath $(BUILD))/formal/$(1).log

.PHONY: formal

formal: $(addprefix formal-,$(FORMAL_NAMES))
	@test -n "$(FORMAL_NAMES)" || { echo "formal: no proofs in formal/"; exit 1; }

formal-%: formal/%.sby
	@mkdir -p $(BUILD)/formal
	$(call formal_lint,$*,,lint)
	$(call formal_lint,$*,-DSM_FORMAL_PROGRESS,lint_progress)
	cd formal && $(TIMED) $(abspath $(BUILD))/formal/$*.time sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby >$(call formal_log,$*) 2>&1 || \
	  { grep -E 'summary|DONE' $(call formal_log,$*); exit 1; }
	@grep -E 'DONE|successful proof|reached cover' $(call formal_log,$*) | sed 's/^SBY [0-9:]* //'

# FORMAT
RTL_SOURCES = $(shell find $(RTL_DIR) -name '*.sv')

format:
	verible-verilog-format --inplace $(RTL_SOURCES)

# The formatter takes several files only with --inplace, which --verify
# keeps from writing.
format-check:
	verible-verilog-format --verify --inplace $(RTL_SOURCES)

# CPU TIME
# CPU and wall seconds of every run that left a record under the build
# folder, by job and by group.
cpu-table:
	@$(PYTHON) dv/scripts/cpu_table.py $(BUILD)

clean:
	rm -rf $(BUILD)
