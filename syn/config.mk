# ============================================================================
# config.mk
# OpenROAD flow configuration for Motala-ACL on ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# make pnr builds each unit alone by setting DESIGN_NAME and
# DESIGN_NICKNAME on the make command line.
export PLATFORM            = asap7
export DESIGN_NAME        ?= macl_top
export DESIGN_NICKNAME    ?= macl

PROJECT_ROOT              := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Signature matcher: its top and its units read its own file list, and
# their layout settings are in config_sig.mk, read at the end of this file.
SIG_DESIGN                := $(filter macl_sig_%,$(DESIGN_NAME))
ifneq ($(SIG_DESIGN),)
RTL_LIST                  ?= $(PROJECT_ROOT)/rtl/sig/sig.f
endif
RTL_LIST                  ?= $(PROJECT_ROOT)/rtl/macl.f

# Nested -f lists are expanded in order
rtl_files = $(foreach entry,$(shell sed -e 's|^-f *|@|' -e '/^+/d' -e '/^\/\//d' $(1)),$(if \
              $(filter @%,$(entry)),$(call rtl_files,$(PROJECT_ROOT)/$(patsubst @%,%,$(entry))),$(PROJECT_ROOT)/$(entry)))

# SIZE=layout is the reduced build that make pnr places and routes. The
# smallest stride counts the design accepts keep every unit, and 256 rules per
# module keep each table above 4,096 bits, so the tables still map to macros.
# Each unit takes the layout values of the parameters it has. The key front
# end keeps the shipped stride counts, because at three IPv4 strides the
# checker hits it receives have no load and their capture would go untimed.
SIZE                      ?= full
LAYOUT_PARAMS_macl_top            = RulesPerModule 256 V4Strides 3 V6Strides 6
LAYOUT_PARAMS_macl_key_frontend   =
LAYOUT_PARAMS_macl_range_bank     =
LAYOUT_PARAMS_macl_stride_bank    = RulesPerModule 256 V4Strides 3 V6Strides 6
LAYOUT_PARAMS_macl_match_reduce   = RulesPerModule 256 V4Strides 3 V6Strides 6
LAYOUT_PARAMS_macl_resolver       = RulesPerModule 256
LAYOUT_PARAMS_macl_update_engine  = RulesPerModule 256 V4Strides 3 V6Strides 6
LAYOUT_PARAMS_macl_csr            = RulesPerModule 256 V4Strides 3 V6Strides 6
ifeq ($(SIZE)-$(SIG_DESIGN),layout-)
ifeq ($(origin LAYOUT_PARAMS_$(DESIGN_NAME)),undefined)
$(error no layout parameters for $(DESIGN_NAME))
endif
export VERILOG_TOP_PARAMS  = $(LAYOUT_PARAMS_$(DESIGN_NAME))
else ifeq ($(filter $(SIZE),full layout),)
$(error SIZE must be full or layout)
endif

export VERILOG_FILES       = $(call rtl_files,$(RTL_LIST))
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl/include
export SDC_FILE            = $(PROJECT_ROOT)/syn/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1

# Full adders go through ABC, not the platform adder map
export ADDER_MAP_FILE     :=

# ----------------------------------------------------------------------------
# Macros behind the RAM wrappers
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# Global routing of the whole layout build at 40 % needed many extra
# iterations to clear overflow, so it and the reduction, which receives the
# table read buses, get a larger core. The register block has more ports
# than a core at 40 % has pin positions on its edge, and the action memory
# macro is 167 um tall, so those units get a larger or a taller core. The
# stride bank gets a die sized for its macro array (stride_bank_macros.tcl).
ifeq ($(SIZE)-$(DESIGN_NAME),layout-macl_top)
export CORE_UTILIZATION    = 30
else ifeq ($(DESIGN_NAME),macl_stride_bank)
export DIE_AREA            = 0 0 193.104 174.42
export CORE_AREA           = 1.08 1.08 192.024 173.34
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/stride_bank_macros.tcl
else ifeq ($(DESIGN_NAME),macl_match_reduce)
export CORE_UTILIZATION    = 30
else ifeq ($(DESIGN_NAME),macl_csr)
export CORE_UTILIZATION    = 15
else ifeq ($(DESIGN_NAME),macl_resolver)
export CORE_UTILIZATION    = 25
export CORE_ASPECT_RATIO   = 2
else
export CORE_UTILIZATION    = 40
endif
export PLACE_DENSITY       = 0.5
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
# Port budgets follow the register clock once the tree is built
export PRE_CTS_TCL         = $(PROJECT_ROOT)/syn/cts_io.tcl

# Macro clock pins get leaf buffers of their own, two macros at most within
# 60 um. The default clusters of four macros up to 333 um apart put the macro
# clock pins about 500 ps behind the registers at BC, and the hold buffers
# that this needed at the macro inputs could not be placed. One macro per
# cluster crashes the clock tree tool.
#
# The stride bank's macros face each other across the channels of their
# array, so one leaf buffer serves the four clock pins of a facing pair.
# Its macro tree is not delayed to the register latency, because every
# macro input comes from a register and every read data bit leaves through
# a port timed from the register clock, and an early macro clock helps both.
ifeq ($(DESIGN_NAME),macl_stride_bank)
export CTS_ARGS            = -sink_clustering_enable -repair_clock_nets \
                             -macro_clustering_size 4 -macro_clustering_max_diameter 30 \
                             -no_insertion_delay
else
export CTS_ARGS            = -sink_clustering_enable -repair_clock_nets \
                             -macro_clustering_size 2 -macro_clustering_max_diameter 60
endif

# Hold is repaired with 20 ps to spare, because the parasitics of detailed
# routing take up to about 10 ps from short paths at BC after the repair at
# global routing. At the address pins of the action memory they took up to
# 32 ps, so the resolver gets 50 ps. At the write-mask pins of the stride
# bank's macros they took up to 27 ps, so it gets 50 ps too.
ifeq ($(DESIGN_NAME),$(filter $(DESIGN_NAME),macl_resolver macl_stride_bank))
export HOLD_SLACK_MARGIN   = 50
else
export HOLD_SLACK_MARGIN   = 20
endif

# Hold buffers HB1xp67 to HB4xp67 are taken out of the platform's ban on
# fractional-drive cells. Their delay per cell is several times that of
# BUFx2, so the hold repair at the macro inputs after clock tree synthesis
# needs about 6,000 cells instead of 10,000, and they fit beside the tables.
# The platform file assigns the list after this one, hence the override.
override export DONT_USE_CELLS = *x1p*_ASAP7* A2O1A1*xp*_ASAP7* AOI*xp*_ASAP7* HAxp*_ASAP7* \
                                 INVxp*_ASAP7* MAJIxp*_ASAP7* NAND*xp*_ASAP7* NOR*xp*_ASAP7* \
                                 O2A1O1*xp*_ASAP7* OAI*xp*_ASAP7* XNOR2xp*_ASAP7* XOR2xp*_ASAP7* \
                                 SDF* ICG*

# ----------------------------------------------------------------------------
# Signature matcher
# ----------------------------------------------------------------------------
# Its layout size, floorplans and clock tree settings override the ones
# above for the matcher's top and units only.
ifneq ($(SIG_DESIGN),)
include $(PROJECT_ROOT)/syn/config_sig.mk
endif
