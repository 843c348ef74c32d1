# ============================================================================
# config_sig.mk
# Layout settings of the signature matcher and its units
# ============================================================================

# Read by config.mk for the matcher's top and units only.

# ----------------------------------------------------------------------------
# Layout size
# ----------------------------------------------------------------------------
# SIZE=layout is the reduced build that make pnr TOP=sig lays out unit by
# unit. Each unit takes the layout values of the parameters it has.
LAYOUT_PARAMS_macl_sig_top       = BeatBytes 2 Class0Capacity 256 Class1Capacity 512 \
                                   Class2Capacity 256
LAYOUT_PARAMS_macl_sig_frontend  = BeatBytes 2
LAYOUT_PARAMS_macl_sig_hash      = BeatBytes 2
LAYOUT_PARAMS_macl_sig_index     = BeatBytes 2 Class0Capacity 256 Class1Capacity 512 \
                                   Class2Capacity 256
LAYOUT_PARAMS_macl_sig_verify    = BeatBytes 2 Class0Capacity 256 Class1Capacity 512 \
                                   Class2Capacity 256
LAYOUT_PARAMS_macl_sig_events    = BeatBytes 2
LAYOUT_PARAMS_macl_sig_csr       = Class0Capacity 256 Class1Capacity 512 Class2Capacity 256

ifeq ($(SIZE),layout)
ifeq ($(origin LAYOUT_PARAMS_$(DESIGN_NAME)),undefined)
$(error no layout parameters for $(DESIGN_NAME))
endif
export VERILOG_TOP_PARAMS  = $(LAYOUT_PARAMS_$(DESIGN_NAME))
endif

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
export CORE_UTILIZATION    = 40
