# LAYOUT
# Each unit is synthesized alone and then placed and routed by laypnr under
# the OpenROAD flow scripts, with the settings of pnr/config.mk.
PNR_UNITS  ?= sm_admin sm_regs sm_chan sm_admin_log sm_recover sm_chunk sm_queue sm_sched sm_bch_enc sm_bch_dec sm_vector sm_wbuf sm_dma sm_bch
PNR_DIR    ?= $(BUILD)/pnr
PNR_CORES  ?= 4
PNR_CONFIG := pnr/config.mk

# Units whose size follows the channel, die and queue counts are laid out
# on the min build, and the others on the reduced build. sm_chunk takes the
# min build as well, because the reduced build's small table banks fall
# under the macro limit and would all be flops. So do sm_vector and sm_wbuf,
# whose arrays do not follow those counts.
pnr_build = $(or $(PNR_BUILD_$(1)),reduced)
PNR_BUILD_sm_admin     := min
PNR_BUILD_sm_admin_log := min
PNR_BUILD_sm_regs      := min
PNR_BUILD_sm_recover   := min
PNR_BUILD_sm_chunk     := min
PNR_BUILD_sm_queue     := min
PNR_BUILD_sm_chan      := min
PNR_BUILD_sm_vector    := min
PNR_BUILD_sm_wbuf      := min

# ABSTRACTS
# A unit's abstract (LEF, WC and BC timing models and GDS) is written from
# a stage of its layout, by default the finished layout of pnr-unit.
ABSTRACT_DIR    ?= $(PNR_DIR)/abstract
ABSTRACT_FROM   ?= $(PNR_DIR)/$(UNIT)
ABSTRACT_SOURCE ?= 6_final

.PHONY: pnr pnr-unit pnr-check pnr-table pnr-abstract

# SHELLS
# sm_bch is laid out as a shell around its decoders and encoder, which are
# placed as hard macros from the abstracts of their own layouts.
PNR_SHELL_UNITS_sm_bch := sm_bch_dec sm_bch_enc
pnr_shell = PNR_SHELL_UNITS="$(PNR_SHELL_UNITS_$(1))" PNR_ABSTRACT_DIR=$(ABSTRACT_DIR)

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: set UNIT"; exit 1; }
	$(call pnr_shell,$(UNIT)) PNR_CORES=$(PNR_CORES) tools/pnr.sh $(PNR_DIR)/$(UNIT) $(UNIT) \
	  pnr/layout_$(call pnr_build,$(UNIT)).f $(PNR_CONFIG)

pnr-abstract:
	@test -n "$(UNIT)" || { echo "pnr-abstract: set UNIT"; exit 1; }
	tools/pnr_abstract.sh $(ABSTRACT_DIR)/$(UNIT) $(UNIT) $(ABSTRACT_FROM) $(ABSTRACT_SOURCE) $(PNR_CONFIG)

# Report and equivalence again on a finished layout
pnr-check:
	@test -n "$(UNIT)" || { echo "pnr-check: set UNIT"; exit 1; }
	$(call pnr_shell,$(UNIT)) PNR_CHECK_ONLY=1 tools/pnr.sh $(PNR_DIR)/$(UNIT) $(UNIT) \
	  pnr/layout_$(call pnr_build,$(UNIT)).f $(PNR_CONFIG)

# A shell comes after its units, with their abstracts written just before it.
pnr_steps = $(foreach unit,$(PNR_UNITS),$(addprefix abstract:,$(PNR_SHELL_UNITS_$(unit))) unit:$(unit))

pnr:
	@status=0; for step in $(pnr_steps); do \
	  case $$step in \
	    abstract:*) $(MAKE) --no-print-directory pnr-abstract UNIT=$${step#abstract:} || status=1 ;; \
	    unit:*)     $(MAKE) --no-print-directory pnr-unit UNIT=$${step#unit:} || status=1 ;; \
	  esac; \
	done; \
	$(PYTHON) pnr/results.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) || status=1; \
	exit $$status

pnr-table:
	$(PYTHON) pnr/results.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

# TILED RAMS
# The RAM wrappers of the layout build against a shadow array, with the
# simulation models of the macros.
RAM_TILES_SOURCES := $(RTL_DIR)/common/sm_ram_1r1w.sv $(RTL_DIR)/common/sm_ram_sp.sv $(addprefix $(RTL_DIR)/macros/,$(file < $(RTL_DIR)/macros/sm_macros.f)) \
                     dv/ram/sm_ram_tiles_tb.sv

.PHONY: ram-tiles
ram-tiles:
	@mkdir -p $(BUILD)/ram_tiles
	cd $(BUILD)/ram_tiles && poppy sim +define+SM_RAM_MACROS $(abspath $(RAM_TILES_SOURCES)) \
	  --top sm_ram_tiles_tb --seed 1 >run.log 2>&1 || { tail -n 20 run.log; exit 1; }
	@grep -q "sm_ram_tiles_tb: pass" $(BUILD)/ram_tiles/run.log || { tail -n 20 $(BUILD)/ram_tiles/run.log; exit 1; }
	@tail -n 1 $(BUILD)/ram_tiles/run.log
