# LAYOUT BUILDS
# The layout file lists add the macro tilings of the RAM wrappers and our
# models of the macros, so make lint reads them as well.
LAYOUT_BUILDS := min reduced

lint: $(foreach build,$(LAYOUT_BUILDS),lint-verilator-layout_$(build) lint-slang-layout_$(build))

lint-verilator-layout_%:
	verilator $(VERILATOR_LINT_FLAGS) --top-module $(TOP) -F pnr/layout_$*.f -F $(RTL_DIR)/sm_checkers.f

lint-slang-layout_%:
	slang $(SLANG_LINT_FLAGS) --top $(TOP) -F pnr/layout_$*.f -F $(RTL_DIR)/sm_checkers.f

# ARRAYS ON MACROS
# Every array over 4,096 bits of a shipped build must tile from at most 16
# macros in the layout build. The list comes from an elaboration of the
# build with the macro tilings.
RAM_ARRAYS_BUILD ?= default

.PHONY: ram-arrays
ram-arrays:
	@mkdir -p $(BUILD)/ram_arrays/$(RAM_ARRAYS_BUILD)
	verilator --json-only -Wno-fatal -Wno-lint -Wno-style --top-module $(TOP) +define+SM_RAM_MACROS \
	  -F $(RTL_DIR)/build_$(RAM_ARRAYS_BUILD).f -F $(RTL_DIR)/macros/sm_macros.f \
	  --Mdir $(BUILD)/ram_arrays/$(RAM_ARRAYS_BUILD) >$(BUILD)/ram_arrays/$(RAM_ARRAYS_BUILD)/json.log 2>&1 || \
	  { tail -n 20 $(BUILD)/ram_arrays/$(RAM_ARRAYS_BUILD)/json.log; exit 1; }
	$(PYTHON) dv/ram/arrays.py $(BUILD)/ram_arrays/$(RAM_ARRAYS_BUILD)/V$(TOP).tree.json 4096
