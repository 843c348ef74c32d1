# ============================================================================
# config_sig.mk
# Layout settings of the signature matcher and its units
# ============================================================================

# Read by config.mk for the matcher's top and units only.

# ----------------------------------------------------------------------------
# Layout size
# ----------------------------------------------------------------------------
# SIZE=layout is the reduced build that make pnr TOP=sig lays out unit by
# unit. Two-byte beats are the narrowest the design accepts and cut every
# per-lane copy to a quarter. Classes 0 and 2 drop to 256 signatures, which
# keeps their flip-flop pilot tables small. Class 1 keeps 2,048, so that its
# pilot table (512 x 16 bits) still exceeds 4,096 bits and maps to macros as
# in the shipped build. The record depth and the stage map are as shipped.
#
# The front end and the register block are laid out at the shipped size,
# because they are small there and the reduced size would take nothing from
# their paths.
LAYOUT_PARAMS_macl_sig_top       = BeatBytes 2 Class0Capacity 256 Class1Capacity 2048 \
                                   Class2Capacity 256
LAYOUT_PARAMS_macl_sig_frontend  =
LAYOUT_PARAMS_macl_sig_hash      = BeatBytes 2
LAYOUT_PARAMS_macl_sig_index     = BeatBytes 2 Class0Capacity 256 Class1Capacity 2048 \
                                   Class2Capacity 256
LAYOUT_PARAMS_macl_sig_verify    = BeatBytes 2 Class0Capacity 256 Class1Capacity 2048 \
                                   Class2Capacity 256
LAYOUT_PARAMS_macl_sig_events    = BeatBytes 2
LAYOUT_PARAMS_macl_sig_csr       =

ifeq ($(SIZE),layout)
ifeq ($(origin LAYOUT_PARAMS_$(DESIGN_NAME)),undefined)
$(error no layout parameters for $(DESIGN_NAME))
endif
export VERILOG_TOP_PARAMS  = $(LAYOUT_PARAMS_$(DESIGN_NAME))
endif

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# The hash is mostly XOR trees and the events unit mostly the read and write
# multiplexers of its record store, so both get a core at 30 %, as the
# classifier's reduction does. The hash has about 32,000 cells at two-byte
# beats, past the 30,000 that route in about an hour. Two bytes are the
# narrowest beat it accepts, and no module inside it closes a stage of its
# own, so it is laid out whole, within the 40,000 cells that the flow takes.
#
# The table units get a fixed die around their macro array (sig_macros.tcl),
# with room on every side for the registers that are not in a channel and
# for the port buffers. The verify array is seven pairs of 2,048 x 39 macros
# in two rows, one row per lane, and the index array is one pair.
ifeq ($(DESIGN_NAME),macl_sig_verify)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 482.166 396.09
export CORE_AREA           = 1.08 1.08 481.086 395.01
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/sig_macros.tcl
else ifeq ($(DESIGN_NAME),macl_sig_index)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 125.064 209.25
export CORE_AREA           = 1.08 1.08 123.984 208.17
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/sig_macros.tcl
else ifeq ($(SIZE)-$(DESIGN_NAME),layout-macl_sig_top)
export CORE_UTILIZATION    = 30
else ifeq ($(DESIGN_NAME),$(filter $(DESIGN_NAME),macl_sig_hash macl_sig_events))
export CORE_UTILIZATION    = 30
else
export CORE_UTILIZATION    = 40
endif

# ----------------------------------------------------------------------------
# Hold repair
# ----------------------------------------------------------------------------
# The table units repair hold with 50 ps to spare, as the classifier's
# macro units do, because detailed routing took up to 32 ps from short paths
# at the macro pins there.
ifeq ($(DESIGN_NAME),$(filter $(DESIGN_NAME),macl_sig_index macl_sig_verify))
export HOLD_SLACK_MARGIN   = 50
endif
