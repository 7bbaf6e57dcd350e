# GATE LEVEL
# The netlist of the whole top from make synth runs the gate-level tests of
# dv/tests/test_gates.py in Poppy, in four states from unknown registers,
# with the platform's cell models and the RAM wrappers' own models behind the
# macro cells of synthesis.
GATES_BUILD   ?= reduced
GATES_SYNTH    = $(BUILD)/synth/sm_top_$(GATES_BUILD)
GATES_DIR      = $(BUILD)/gates_$(GATES_BUILD)
GATES_TIMEOUT ?= 7200
GATES_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATES_DEFINES  = $(patsubst +define+%,%,$(filter +define+%,$(file < $(RTL_DIR)/build_$(GATES_BUILD).f)))
GATES_PACKAGES = $(addprefix $(RTL_DIR)/,$(filter %_pkg.sv,$(file < $(RTL_DIR)/sm_rtl.f)))
GATES_SOURCES  = $(GATES_PACKAGES) $(RTL_DIR)/common/sm_ram_1r1w.sv $(RTL_DIR)/common/sm_ram_sp.sv \
                 $(GATES_SYNTH)/netlist.v $(GATES_DIR)/rams.sv $(TOP_HARNESS)

.PHONY: gates
gates:
	@test -s $(GATES_SYNTH)/netlist.v || { echo "gates: no netlist, run make synth SYNTH_BUILD=$(GATES_BUILD)"; exit 1; }
	@mkdir -p $(GATES_DIR)
	@rm -f $(GATES_DIR)/results.xml
	$(PYTHON) tools/gate_rams.py $(GATES_SYNTH) $(GATES_DIR)/rams.sv
	cd $(GATES_DIR) && env $(call sim_test_env,gates_$(GATES_BUILD),sm_tb,test_gates,$(TOP_PATH)) \
	  COCOTB_RESULTS_FILE=$(abspath $(GATES_DIR))/results.xml \
	  timeout --kill-after=30 $(GATES_TIMEOUT) \
	  poppy sim --top sm_tb --timescale $(SIM_TIMESCALE) -vpi $(COCOTB_VPI_ICARUS) --seed 1 -nospecify \
	    $(call sim_defines,$(GATES_DEFINES)) $(abspath $(GATES_SOURCES) $(GATES_CELLS)) \
	    $(TOP_PLUSARGS_$(GATES_BUILD)) >sim.log 2>&1; echo $$? >sim.rc
	@test -s $(GATES_DIR)/results.xml || { tail -n 30 $(GATES_DIR)/sim.log; echo "gates: no results"; exit 1; }
	$(PYTHON) dv/scripts/check_results.py $(GATES_DIR)/results.xml
