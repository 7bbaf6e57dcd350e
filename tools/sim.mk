# SETTINGS
# SIM and SIM_COVERAGE given on the command line or in the environment
# apply to every suite. Left empty, each suite takes its own <suite>_SIM
# and <suite>_COVERAGE, and SIM_DEFAULT without counting when it sets none.
SIM_DEFAULT := poppy
SIM          ?=
SIM_COVERAGE ?=
SIM_SEED    ?= 1
SIM_TIMEOUT ?= 900
SIM_JOBS    ?= $(shell nproc)
PYTHON      ?= python3
BUILD       ?= build
RTL_DIR     ?= rtl

SIM_CHECKERS ?= $(RTL_DIR)/sm_checkers.f
SIM_TIMESCALE := 1ns/1ps

SUITES        :=
SUITE_RESULTS :=

# COCOTB LOOKUPS
# Each lookup runs once, and only when a simulation needs it.
sim_memo = $(or $(sim_memo_$(1)),$(eval sim_memo_$(1) := $(shell $(PYTHON) -m cocotb_tools.config $(2)))$(sim_memo_$(1)))

COCOTB_PYTHON_BIN  = $(call sim_memo,python_bin,--python-bin)
COCOTB_LIBPYTHON   = $(call sim_memo,libpython,--libpython)
COCOTB_ENTRY       = $(call sim_memo,entry,--pygpi-entry-point)
COCOTB_LIB_DIR     = $(call sim_memo,lib_dir,--lib-dir)
COCOTB_SHARE       = $(call sim_memo,share,--share)
COCOTB_VPI_ICARUS  = $(call sim_memo,vpi_icarus,--lib-name-path vpi icarus)

COCOTB_ENV = \
  PYGPI_PYTHON_BIN=$(COCOTB_PYTHON_BIN) \
  GPI_USERS='$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)'

# LIST HELPERS
sim_empty :=
sim_space := $(sim_empty) $(sim_empty)
sim_comma := ,
sim_join = $(subst $(sim_space),$(2),$(strip $(1)))

# Per-suite settings: <suite>_SEED, <suite>_TIMEOUT, <suite>_DUT (the module
# that starts in random state, the top level by default), <suite>_STATES
# (four: Poppy runs the whole design from unknown values in four states),
# <suite>_PLUSARGS,
# <suite>_FLAGS (more Poppy options), <suite>_SIM and <suite>_COVERAGE.
sim_seed     = $(or $($(1)_SEED),$(SIM_SEED))
sim_name     = $(or $(SIM),$($(1)_SIM),$(SIM_DEFAULT))
sim_counting = $(filter 1,$(or $(SIM_COVERAGE),$($(1)_COVERAGE)))
sim_timeout  = $(or $($(1)_TIMEOUT),$(SIM_TIMEOUT))
sim_dut      = $(or $($(1)_DUT),$(2))
sim_defines  = $(addprefix +define+,$(1))
sim_files    = -F $(abspath $(1)) -F $(abspath $(SIM_CHECKERS)) \
               $(foreach file,$(2),$(if $(filter %.f,$(file)),-F $(abspath $(file)),$(abspath $(file))))

# $(1) suite, $(2) top level, $(3) test modules, $(4) python path
sim_test_env = \
  COCOTB_TEST_MODULES=$(call sim_join,$(3),$(sim_comma)) \
  COCOTB_TOPLEVEL=$(2) \
  COCOTB_RESULTS_FILE=$(abspath $(BUILD)/$(1))/results.xml \
  COCOTB_RANDOM_SEED=$(call sim_seed,$(1)) \
  $(if $(TEST_FILTER),COCOTB_TEST_FILTER='$(TEST_FILTER)') \
  PYTHONPATH=$(call sim_join,$(abspath $(4)),:) \
  $(COCOTB_ENV)

# The simulator exits 0 when a cocotb test fails, so the status goes to
# sim.rc and the verdict comes from results.xml. A missing results file
# means the build failed, the run crashed or the time limit was reached.
define sim_finish
	@test -s $(BUILD)/$(1)/results.xml || { \
	  tail -n 40 $(BUILD)/$(1)/sim.log; \
	  echo "$(1): no results (status $$(cat $(BUILD)/$(1)/sim.rc), log in $(BUILD)/$(1)/sim.log)"; \
	  exit 1; }
endef

# POPPY
# --stop-after-errors 1 ends the run at the first failed assertion or $error,
# so cocotb marks the test that was running as failed.
define sim_run_poppy
	@rm -f $(BUILD)/$(1)/results.xml $(BUILD)/$(1)/sim.rc
	@mkdir -p $(BUILD)/$(1)
	@echo "SIM $(1): $(3) on poppy, log in $(BUILD)/$(1)/sim.log"
	@cd $(BUILD)/$(1) && env $(call sim_test_env,$(1),$(3),$(4),$(5)) \
	  $(TIMED) sim.time timeout --kill-after=30 $(call sim_timeout,$(1)) \
	  poppy sim \
	    --top $(3) \
	    --timescale $(SIM_TIMESCALE) \
	    -vpi $(COCOTB_VPI_ICARUS) \
	    --seed $(call sim_seed,$(1)) \
	    $(if $(filter four,$($(1)_STATES)),,--two-state=random:$(call sim_seed,$(1)) \
	      --two-state-module $(call sim_dut,$(1),$(3))) \
	    --stop-after-errors 1 \
	    $(if $(filter 1,$(SIM_WAVES)),-vcd waves.vcd) \
	    $($(1)_FLAGS) \
	    $(call sim_defines,$(6)) \
	    $(call sim_files,$(2),$(7)) \
	    $($(1)_PLUSARGS) \
	  >sim.log 2>&1; echo $$? >sim.rc
	$(call sim_finish,$(1))
endef

# VERILATOR
# Warnings do not stop this build, because the lint target owns them.
# Counting (SIM_COVERAGE=1 or <suite>_COVERAGE=1) adds line and branch
# points and the cover properties. One Vtop is
# built for each top level, file list, define set, flag set and coverage
# setting, and every suite with the same ones runs it, since cocotb takes
# the test modules from the environment at run time.

# Model speed and compile time
# Modules are inlined, because the reduced sm_tb model then runs a third
# faster for about 300 more CPU seconds of build, which one CI run repays
# many times over. With make test-top_kills_more TEST_FILTER=HostBackpressure
# the run took 79 user CPU seconds against 120 with -fno-inline, and the
# build 546 against 243, with the same 6,066 counted points. Small files are
# compiled in groups, because the headers alone cost each file about 2 CPU
# seconds, and the code that runs only at start-up is compiled without
# optimization. The model's fast path and Verilator's runtime take -O2
# instead of -Os, which cut the CPU time of top_bringup by 3 to 7 % in two
# runs for about 10 % more build time. The RTL assigns no X, so
# --x-assign fast below changes nothing but speed.
VERILATOR_GROUPS    ?= 24
VERILATOR_SIM_FLAGS ?= -O2 --output-groups $(VERILATOR_GROUPS) -MAKEFLAGS OPT_SLOW=-O0 \
                       -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2

# A top level may name a configuration file (<top>_VERILATOR_CONFIG) that
# makes public only the signals its tests reach. Without one every signal is
# public, which blocks most of Verilator's optimization.
verilator_public = $(if $($(1)_VERILATOR_CONFIG),$(abspath $($(1)_VERILATOR_CONFIG)),--public-flat-rw)

# $(1) suite, $(2) file list, $(3) top level, $(6) defines
verilator_key = $(subst /,_,$(subst =,_,$(subst $(sim_space),_,$(strip \
  $(3) $(basename $(notdir $(2))) $(6) $(subst -,,$($(1)_VERILATOR_FLAGS)) $(if $(call sim_counting,$(1)),coverage)))))
verilator_dir = $(BUILD)/verilator/$(call verilator_key,$(1),$(2),$(3),,,$(6))
VERILATOR_KEYS :=

# $(1) key folder, $(2) suite, $(3) file list, $(4) top level, $(5) defines, $(6) extra sources
define verilator_build
VERILATOR_KEYS += $(1)

$(1)/Vtop: FORCE
	@mkdir -p $(1)
	@echo "VERILATE $(notdir $(1)), log in $(1)/build.log"
	@$(TIMED) $(1)/build.time verilator --cc --exe --build -j $(SIM_JOBS) \
	  -Mdir $(1)/obj \
	  --top-module $(4) \
	  --prefix Vtop -o ../Vtop \
	  --vpi $(call verilator_public,$(4)) \
	  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  --timescale $(SIM_TIMESCALE) \
	  --assert \
	  --x-assign fast --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style \
	  $(if $(call sim_counting,$(2)),--coverage-line --coverage-user) \
	  $(if $(filter 1,$(SIM_WAVES)),--trace-fst --trace-structs) \
	  $(VERILATOR_SIM_FLAGS) \
	  $($(2)_VERILATOR_FLAGS) \
	  $(call sim_defines,$(5)) \
	  $(call sim_files,$(3),$(6)) \
	  $(COCOTB_SHARE)/lib/verilator/verilator.cpp \
	  >$(1)/build.log 2>&1 || { tail -n 40 $(1)/build.log; echo "$(notdir $(1)): verilator build failed"; exit 1; }
endef

define sim_run_verilator
	@rm -f $(BUILD)/$(1)/results.xml $(BUILD)/$(1)/sim.rc
	@mkdir -p $(BUILD)/$(1)
	@echo "SIM $(1): $(3) on verilator ($(notdir $(VERILATOR_DIR))), log in $(BUILD)/$(1)/sim.log"
	@cd $(BUILD)/$(1) && env $(call sim_test_env,$(1),$(3),$(4),$(5)) \
	  $(TIMED) sim.time timeout --kill-after=30 $(call sim_timeout,$(1)) \
	  $(abspath $(VERILATOR_DIR))/Vtop \
	    $(if $(filter 1,$(SIM_WAVES)),--trace) \
	    +verilator+rand+reset+2 \
	    +verilator+seed+$(call sim_seed,$(1)) \
	    $(if $(call sim_counting,$(1)),+verilator+coverage+file+coverage.dat) \
	    $($(1)_PLUSARGS) \
	  >sim.log 2>&1; echo $$? >sim.rc
	$(call sim_finish,$(1))
endef

# SUITE MACRO
# $(eval $(call cocotb_suite,NAME,FILE_LIST,TOPLEVEL,TEST_MODULES,PYTHON_PATH,DEFINES,EXTRA_SOURCES))
#   NAME           suite name, results in $(BUILD)/NAME/results.xml
#   FILE_LIST      build file list, for example $(RTL_DIR)/build_default.f
#   TOPLEVEL       top-level module
#   TEST_MODULES   Python test modules, space separated
#   PYTHON_PATH    folders for the test modules and their imports
#   DEFINES        extra defines, NAME or NAME=VALUE, optional
#   EXTRA_SOURCES  testbench sources or .f files, optional
# Defines test-NAME, which runs the suite and fails on any unexpected
# failure, and adds the results file to SUITE_RESULTS for make test.
define cocotb_suite
SUITES += $(1)
SUITE_RESULTS += $(BUILD)/$(1)/results.xml

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/results.xml
	$(PYTHON) dv/scripts/check_results.py $(BUILD)/$(1)/results.xml

$(BUILD)/$(1)/results.xml: VERILATOR_DIR := $(call verilator_dir,$(1),$(2),$(3),,,$(6))
$(BUILD)/$(1)/results.xml: FORCE $(if $(filter verilator,$(call sim_name,$(1))),$(call verilator_dir,$(1),$(2),$(3),,,$(6))/Vtop)
	$$(call sim_run_$(call sim_name,$(1)),$(1),$(2),$(3),$(4),$(5),$(6),$(7))

$(if $(filter verilator,$(call sim_name,$(1))),$(if $(filter $(call verilator_dir,$(1),$(2),$(3),,,$(6)),$(VERILATOR_KEYS)),,\
  $(eval $(call verilator_build,$(call verilator_dir,$(1),$(2),$(3),,,$(6)),$(1),$(2),$(3),$(6),$(7)))))
endef

.PHONY: FORCE
FORCE:
