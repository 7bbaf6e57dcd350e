# GATE LEVEL
# The tests of dv/tests/test_gates.py run on the synthesized netlist of the
# whole top. The build is sized for them: by default the min build (2
# channels of 1 die) with 64 chunks a parallel unit, the fewest that the
# specification allows, so the rebuild of the chunk table at enable is
# short. GATES_BUILD=reduced or min takes a shipped build instead.
#
# ResetFromUnknown runs in Poppy in four states from unknown registers, with
# the platform's cell models (RVT verilog, no specify blocks). The write,
# read and completion test runs under Verilator on the same netlist, written
# flat with the logic of the Liberty functions, because Poppy took over two
# hours for it on a larger build. Both runs keep the RAM wrappers' own
# models behind the macro cells of synthesis.
GATES_BUILD   ?= small
GATES_DIR      = $(BUILD)/gates_$(GATES_BUILD)
GATES_SYNTH    = $(BUILD)/synth/sm_top_gates_$(GATES_BUILD)
GATES_TIMEOUT ?= 3600
GATES_POPPY_FLAGS ?=
GATES_BASE_small    := min
GATES_DEFINES_small := SM_CHUNKS_PER_PU=64
TOP_PLUSARGS_small  := +channels=2 +dies=1 +io_queues=2 +chunks=64
GATES_BASE     = $(or $(GATES_BASE_$(GATES_BUILD)),$(GATES_BUILD))
GATES_LIST     = $(GATES_DIR)/build.f
GATES_DEFINES  = $(patsubst +define+%,%,$(filter +define+%,$(file < $(RTL_DIR)/build_$(GATES_BASE).f))) \
                 $(GATES_DEFINES_$(GATES_BUILD))
GATES_PLUSARGS = $(TOP_PLUSARGS_$(GATES_BUILD))
GATES_PACKAGES = $(addprefix $(RTL_DIR)/,$(filter %_pkg.sv,$(file < $(RTL_DIR)/sm_rtl.f)))
GATES_RTL      = $(GATES_PACKAGES) $(RTL_DIR)/common/sm_ram_1r1w.sv $(RTL_DIR)/common/sm_ram_sp.sv \
                 $(GATES_DIR)/rams.sv $(TOP_HARNESS)
GATES_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATES_LIBERTY  = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GATES_VERILATOR = $(GATES_DIR)/verilator
GATES_VERILATOR_FLAGS ?= -O3 --output-groups $(VERILATOR_GROUPS)
GATES_CXX_FLAGS       ?= OPT_FAST=-O1 OPT_SLOW=-O0

.PHONY: gates gates-synth gates-reset gates-traffic

# The reset run and the Verilator build of the model each take 5 to 9 GB,
# so the two never run at once.
.NOTPARALLEL: gates

gates: gates-reset gates-traffic
	$(PYTHON) dv/scripts/check_results.py $(GATES_DIR)/reset/results.xml $(GATES_DIR)/traffic/results.xml

# SYNTHESIS
# make gates synthesizes only when no netlist is there, and make gates-synth
# always does.
define gates_synth
	@mkdir -p $(GATES_DIR)
	printf '%s\n' $(addprefix +define+,$(GATES_DEFINES_$(GATES_BUILD))) "-F $(abspath $(RTL_DIR))/build_$(GATES_BASE).f" \
	  >$(GATES_LIST)
	SYNTH_THREADS=$(SYNTH_THREADS) tools/synth.sh $(GATES_SYNTH) sm_top $(GATES_LIST) $(SYNTH_SDC)
endef

gates-synth:
	$(gates_synth)

$(GATES_SYNTH)/netlist.v:
	$(gates_synth)

$(GATES_DIR)/rams.sv: $(GATES_SYNTH)/netlist.v
	@mkdir -p $(GATES_DIR)
	$(PYTHON) tools/gate_rams.py $(GATES_SYNTH) $@

# RESET FROM UNKNOWN
gates-reset: $(GATES_DIR)/rams.sv
	@mkdir -p $(GATES_DIR)/reset
	@rm -f $(GATES_DIR)/reset/results.xml
	cd $(GATES_DIR)/reset && env $(call sim_test_env,gates_$(GATES_BUILD),sm_tb,test_gates,$(TOP_PATH)) \
	  COCOTB_RESULTS_FILE=$(abspath $(GATES_DIR))/reset/results.xml COCOTB_TEST_FILTER=ResetFromUnknown \
	  $(TIMED) sim.time timeout --kill-after=30 $(GATES_TIMEOUT) \
	  poppy sim --top sm_tb --timescale $(SIM_TIMESCALE) -vpi $(COCOTB_VPI_ICARUS) --seed 1 -nospecify $(GATES_POPPY_FLAGS) \
	    $(call sim_defines,$(GATES_DEFINES)) $(abspath $(GATES_RTL) $(GATES_SYNTH)/netlist.v $(GATES_CELLS)) \
	    $(GATES_PLUSARGS) >sim.log 2>&1; echo $$? >sim.rc
	@test -s $(GATES_DIR)/reset/results.xml || \
	  { tail -n 30 $(GATES_DIR)/reset/sim.log; echo "gates: no results from the reset test"; exit 1; }

# WRITE, READ AND COMPLETION ON EVERY CHANNEL
# gate_flat.py writes the netlist as one flat module, each cell as assigns
# of its Liberty functions and each register as its own always block.
# Verilator then reads plain logic. With the netlist's half a million cell
# instances it had not finished after half an hour at 5 GB, and Yosys ran
# out of a 9 GB limit flattening them. The RAM macro cells keep their
# models. The C++ is compiled after Verilator has ended, so that the two
# never hold their memory at once.
$(GATES_DIR)/flat.v: $(GATES_SYNTH)/netlist.v tools/gate_flat.py
	@mkdir -p $(GATES_DIR)
	$(PYTHON) tools/gate_flat.py $< $@ $(GATES_LIBERTY)

# Yosys proves the written logic of every cell type in the netlist equal to
# its own reading of the Liberty functions, registers included.
GATES_CELL_CHECK = $(foreach lib,$(GATES_LIBERTY),read_liberty -ignore_miss_func $(lib);) \
  read_verilog cells.v; rename gate_cells gold; read_verilog cells_flat.v; rename gate_cells gate; \
  proc; flatten; async2sync; miter -equiv -flatten -make_outputs gold gate miter; hierarchy -top miter; \
  sat -verify -tempinduct -prove trigger 0 -set-init-zero -seq 1 -maxsteps 4 miter

$(GATES_DIR)/cells/check.log: $(GATES_SYNTH)/netlist.v tools/gate_flat.py tools/gate_cells.py
	@mkdir -p $(GATES_DIR)/cells
	@rm -f $@
	cd $(GATES_DIR)/cells && $(PYTHON) $(abspath tools/gate_cells.py) $(abspath $(GATES_SYNTH))/cells.txt cells.v $(GATES_LIBERTY) && \
	  $(PYTHON) $(abspath tools/gate_flat.py) cells.v cells_flat.v $(GATES_LIBERTY) && \
	  yosys -q -l check.tmp -p "$(GATES_CELL_CHECK)" >/dev/null && mv check.tmp check.log || \
	  { tail -n 20 check.tmp; echo "gates: the written cells differ from their Liberty functions"; exit 1; }

$(GATES_VERILATOR)/Vtop: $(GATES_DIR)/flat.v $(GATES_DIR)/rams.sv $(GATES_DIR)/cells/check.log
	@mkdir -p $(GATES_VERILATOR)
	@rm -f $@
	$(TIMED) $(GATES_VERILATOR)/verilate.time verilator --cc --exe -Mdir $(GATES_VERILATOR)/obj --top-module sm_tb \
	  --prefix Vtop -o ../Vtop --vpi $(abspath dv/tb/sm_tb.vlt) \
	  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  --timescale $(SIM_TIMESCALE) --timing --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style $(GATES_VERILATOR_FLAGS) \
	  $(call sim_defines,$(GATES_DEFINES)) $(abspath $(GATES_RTL) $(GATES_DIR)/flat.v) \
	  $(COCOTB_SHARE)/lib/verilator/verilator.cpp \
	  >$(GATES_VERILATOR)/build.log 2>&1 || { tail -n 30 $(GATES_VERILATOR)/build.log; exit 1; }
	$(TIMED) $(GATES_VERILATOR)/compile.time $(MAKE) -C $(GATES_VERILATOR)/obj -f Vtop.mk -j $(SIM_JOBS) $(GATES_CXX_FLAGS) \
	  >>$(GATES_VERILATOR)/build.log 2>&1 || { tail -n 30 $(GATES_VERILATOR)/build.log; exit 1; }

gates-traffic: $(GATES_VERILATOR)/Vtop
	@mkdir -p $(GATES_DIR)/traffic
	@rm -f $(GATES_DIR)/traffic/results.xml
	cd $(GATES_DIR)/traffic && env $(call sim_test_env,gates_$(GATES_BUILD),sm_tb,test_gates,$(TOP_PATH)) \
	  COCOTB_RESULTS_FILE=$(abspath $(GATES_DIR))/traffic/results.xml COCOTB_TEST_FILTER=WriteAndReadEveryChannel \
	  $(TIMED) sim.time timeout --kill-after=30 $(GATES_TIMEOUT) \
	  $(abspath $(GATES_VERILATOR))/Vtop +verilator+rand+reset+2 +verilator+seed+1 $(GATES_PLUSARGS) \
	  >sim.log 2>&1; echo $$? >sim.rc
	@test -s $(GATES_DIR)/traffic/results.xml || \
	  { tail -n 30 $(GATES_DIR)/traffic/sim.log; echo "gates: no results from the traffic test"; exit 1; }
