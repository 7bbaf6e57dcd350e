export PLATFORM         = asap7
export DESIGN_NAME     ?= sm_admin
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export SDC_FILE = $(realpath $(dir $(DESIGN_CONFIG))../syn/sm_top.sdc)

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# HOLD MARGIN
# Hold is repaired on estimated parasitics. Input paths of sm_admin met hold
# there by a few picoseconds and then missed it by 23 ps at BC with the
# extracted ones, so the repair keeps a margin.
export HOLD_SLACK_MARGIN = 30
export POST_CTS_TCL      = $(dir $(DESIGN_CONFIG))hold.tcl

# Once its macro columns kept their full channels, sm_wbuf missed hold at
# BC by 15.7 ps after routing, on an input path with a long wire into the
# encoder data FIFO, so its repairs keep a wider margin.
ifeq ($(DESIGN_NAME),sm_wbuf)
export HOLD_SLACK_MARGIN = 40
endif

# FLOORPLAN
# The units have a thousand or more ports each, so the core is kept
# sparse enough that every pin finds a track on the edge.
export CORE_UTILIZATION ?= 30

# sm_vector's macros spread it over about 110,000 um2 at 30%, and its clock
# tree of some 410 ps then costs the hold buffers of every input path more
# than the setup slack of the port budget, so its core is packed closer.
ifeq ($(DESIGN_NAME),sm_vector)
export CORE_UTILIZATION = 40
endif

# sm_dma at 30% had a clock tree of up to 566 ps, which every output path
# pays for and every input path pays again in hold buffers. At 40% global
# routing did not close near the PRP table macros. At 35% it routes, with a
# tree of 349 to 364 ps. The repairs keep 20 ps of setup in hand, because a
# repair that ended at +16.6 ps on estimated wires once lost it all in
# routing.
ifeq ($(DESIGN_NAME),sm_dma)
export CORE_UTILIZATION   = 35
export SETUP_SLACK_MARGIN = 20
endif
# sm_enc_source is small and has some 1,460 ports, which do not fit on the
# edge of a 30% core.
ifeq ($(DESIGN_NAME),sm_enc_source)
export CORE_UTILIZATION = 20
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.50

# sm_bch_dec spent 72 minutes of global placement in the timing-driven
# passes, which resize the whole netlist at each step, and still left setup
# at -1,769 ps for the placement repair. The placer runs without them for
# this unit and leaves timing to the repairs after it.
ifeq ($(DESIGN_NAME),sm_bch_dec)
export GPL_TIMING_DRIVEN = 0
endif

# The sum trees of sm_bch_dec's Chien search asked for 95% of the routing
# tracks of a 30% core, and global routing did not close. Its core and
# placement are spread out to give them room.
ifeq ($(DESIGN_NAME),sm_bch_dec)
export CORE_UTILIZATION = 15
export PLACE_DENSITY    = 0.30
endif

# MACROS
# The RAM wrappers tile large arrays from the platform's register files and
# one-port RAMs.
MACRO_CELLS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
              fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
              fakeram7_128x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach cell,$(MACRO_CELLS),$(PLATFORM_DIR)/lef/$(cell).lef)
export ADDITIONAL_LIBS = $(foreach cell,$(MACRO_CELLS),$(PLATFORM_DIR)/lib/NLDM/$(cell).lib)
export MACRO_PLACE_HALO = 2 2

# The platform's grids leave the M4 supply pins of the RAM macros
# unconnected, so the grid has a macro part of its own.
export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn.tcl
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export GDS_ALLOW_EMPTY  = fake.*

# SHELL OF sm_bch
# The decoders and the encoder are hard macros, read from the abstracts of
# their own layouts (LEF, a timing model for each corner and GDS). The die
# holds the two decoders side by side with the encoder between them on the
# lower edge, and the channel above and beside the encoder takes the
# shell's own logic.
ifeq ($(DESIGN_NAME),sm_bch)
SHELL_UNITS   = sm_bch_dec sm_bch_enc
SHELL_CHANNEL = 30
SHELL_EDGE    = 8.64
unit_view     = $(PNR_ABSTRACT_DIR)/$(1)/$(1)$(2)

export ADDITIONAL_LEFS += $(foreach unit,$(SHELL_UNITS),$(call unit_view,$(unit),.lef))
export WC_LIB_FILES    += $(foreach unit,$(SHELL_UNITS),$(call unit_view,$(unit),_WC.lib))
export BC_LIB_FILES    += $(foreach unit,$(SHELL_UNITS),$(call unit_view,$(unit),_BC.lib))
export ADDITIONAL_GDS   = $(wildcard $(foreach unit,$(SHELL_UNITS),$(call unit_view,$(unit),.gds)))

# A unit whose abstract comes from a stage before its layout was finished
# has no GDS, and its cell stays empty in the shell's GDS.
SHELL_NO_GDS = $(foreach unit,$(SHELL_UNITS),$(if $(wildcard $(call unit_view,$(unit),.gds)),,$(unit)))
export GDS_ALLOW_EMPTY = $(subst $() ,|,$(strip fake.* $(SHELL_NO_GDS)))

# The die is the two decoders, the encoder and two channels wide, with an
# edge of two strap pitches above and below the decoders for the supply
# ring and the pins. The core keeps the margin of the units.
SHELL_DIE := $(shell awk -v channel=$(SHELL_CHANNEL) -v edge=$(SHELL_EDGE) \
  'FNR == 1 { unit++ } /^  SIZE/ { width[unit] = $$2; height[unit] = $$4 } \
   END { w = 2 * width[1] + width[2] + 2 * channel + 8; \
         h = (height[1] > height[2] ? height[1] : height[2]) + 2 * edge; \
         printf "%.3f %.3f", int(w / 0.432 + 1) * 0.432, int(h / 0.27 + 1) * 0.27 }' \
  $(call unit_view,sm_bch_dec,.lef) $(call unit_view,sm_bch_enc,.lef))
undefine CORE_UTILIZATION
export DIE_AREA  = 0 0 $(SHELL_DIE)
export CORE_AREA = 2.052 2.16 $(shell echo $(SHELL_DIE) | awk '{ printf "%.3f %.3f", $$1 - 2, $$2 - 2 }')

export MACRO_PLACEMENT_TCL   = $(dir $(DESIGN_CONFIG))shell_macros.tcl
export POST_PDN_TCL          = $(dir $(DESIGN_CONFIG))unit_supply.tcl
export PRE_IO_PLACEMENT_TCL  = $(dir $(DESIGN_CONFIG))shell_pins.tcl

# The units' timing models carry their own clock trees as insertion delay.
# The port budget counts from the clock edge at each unit's clock pin, so
# the shell's tree brings the edge to the macros' pins and to its own
# registers together and does not balance its registers against the trees
# inside the units. Balanced, the registers sat 420 to 840 ps down the tree
# and the shell's own ports were left no time.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
endif
