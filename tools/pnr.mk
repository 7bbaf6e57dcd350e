# LAYOUT
# Each unit is synthesized alone and then placed and routed by laypnr under
# the OpenROAD flow scripts, with the settings of pnr/config.mk.
PNR_UNITS  ?= sm_admin sm_regs sm_chan sm_admin_log sm_recover sm_chunk sm_queue sm_sched sm_media_route sm_enc_source \
              sm_bch_enc sm_bch_dec sm_vector sm_wbuf sm_dma sm_bch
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

# ASSEMBLY
# The top of the reduced build is timed with every unit as the timing model
# of its own layout on that build. Units that pnr lays out on the min build
# are laid out again on the reduced build under $(PNR_DIR)/reduced, and the
# sm_bch shell stands for its decoders and encoder. A unit whose layout
# lacks the stage ASSEMBLY_SOURCE is laid out first, and the run fails if
# it still lacks it. ASSEMBLY_SOURCE_<unit> takes an earlier stage for one
# unit, for early abstracts.
ASSEMBLY_UNITS  := sm_regs sm_queue sm_admin sm_admin_log sm_dma sm_vector sm_chunk sm_wbuf \
                   sm_sched sm_chan sm_bch sm_recover
ASSEMBLY_DIR    ?= $(PNR_DIR)/assembly
ASSEMBLY_SOURCE ?= 6_final

assembly_layout = $(if $(filter reduced,$(call pnr_build,$(1))),$(PNR_DIR)/$(1),$(PNR_DIR)/reduced/$(1))
assembly_source = $(or $(ASSEMBLY_SOURCE_$(1)),$(ASSEMBLY_SOURCE))
assembly_steps  = $(foreach unit,$(ASSEMBLY_UNITS),$(unit):$(call assembly_layout,$(unit)):$(call assembly_source,$(unit)))
assembly_done   = test -f $(2)/results/asap7/$(1)/base/$(3).odb

# An abstract is written again unless it was written after its stage, from
# the same layout and stage. A shell's abstract reads the models of its
# units from ABSTRACT_DIR, as its layout did.
assembly_current = { source=$(ASSEMBLY_DIR)/abstract/$(1)/source.txt; \
  test $$source -nt $(2)/results/asap7/$(1)/base/$(3).odb && \
  grep -qx "stage $(3)" $$source && grep -qx "layout $$(cd $(2) && pwd)" $$source; }

.PHONY: pnr-assembly pnr-assembly-layout

pnr-assembly:
	@for step in $(assembly_steps); do \
	  set -- $$(echo $$step | tr : ' '); unit=$$1; layout=$$2; stage=$$3; \
	  if ! $(call assembly_done,$$unit,$$layout,$$stage); then \
	    echo "pnr-assembly: no $$stage of $$unit in $$layout, laying it out"; \
	    $(MAKE) --no-print-directory pnr-assembly-layout UNIT=$$unit || exit 1; \
	  fi; \
	  $(call assembly_done,$$unit,$$layout,$$stage) || \
	    { echo "pnr-assembly: no $$stage of $$unit in $$layout"; exit 1; }; \
	  if $(call assembly_current,$$unit,$$layout,$$stage); then \
	    echo "pnr-assembly: abstract of $$unit is newer than its $$stage"; \
	  else \
	    PNR_ABSTRACT_DIR=$(abspath $(ABSTRACT_DIR)) \
	      tools/pnr_abstract.sh $(ASSEMBLY_DIR)/abstract/$$unit $$unit $$layout $$stage $(PNR_CONFIG) || exit 1; \
	  fi; \
	done; \
	PNR_CORES=$(PNR_CORES) tools/pnr_assembly.sh $(ASSEMBLY_DIR) pnr/layout_reduced.f $(PNR_CONFIG) $(ASSEMBLY_UNITS)

# A shell's units are laid out when they lack a finished layout, and their
# abstracts are written again before the shell.
pnr-assembly-layout:
	@test -n "$(UNIT)" || { echo "pnr-assembly-layout: set UNIT"; exit 1; }
ifeq ($(call pnr_build,$(UNIT)),reduced)
	@for unit in $(PNR_SHELL_UNITS_$(UNIT)); do \
	  $(call assembly_done,$$unit,$(PNR_DIR)/$$unit,$(ABSTRACT_SOURCE)) || \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || exit 1; \
	  $(MAKE) --no-print-directory pnr-abstract UNIT=$$unit || exit 1; \
	done
	$(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT)
else
	$(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT) PNR_DIR=$(PNR_DIR)/reduced \
	  PNR_BUILD_$(UNIT)=reduced ABSTRACT_DIR=$(ABSTRACT_DIR)
endif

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
