# ============================================================================
# Makefile
# Synthesis, timing and layout through the OpenROAD flow
# ============================================================================

# ----------------------------------------------------------------------------
# Locations
# ----------------------------------------------------------------------------
# FLOW_HOME is taken from the environment when set, else the flow directory
# of the OpenROAD flow container.
FLOW_HOME  ?= /OpenROAD-flow-scripts/flow
BUILD      ?= build
BUILD_DIR  := $(if $(filter /%,$(BUILD)),$(BUILD),$(abspath ../$(BUILD)))
CONFIG     ?= $(abspath config.mk)
NUM_CORES  ?= 4
PYTHON     ?= python3

# full for make synth, layout for make pnr
SIZE       ?= full
WORK       ?= $(BUILD_DIR)/syn/$(SIZE)
PNR_WORK   ?= $(BUILD_DIR)/pnr
FLOW_PATH  := asap7/macl/base

FLOW       := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CONFIG) FLOW_HOME=$(FLOW_HOME) \
              NUM_CORES=$(NUM_CORES)
ORFS       := $(FLOW) WORK_HOME=$(WORK) SIZE=$(SIZE)
PNR        := $(FLOW) WORK_HOME=$(PNR_WORK) SIZE=layout

# Yosys abc stalls when TMPDIR is long
export TMPDIR := /tmp

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: synth timing pnr pnr-check check-flow clean

synth: check-flow
	$(ORFS) synth
	$(MAKE) timing

timing: check-flow
	$(ORFS) run RUN_SCRIPT=$(abspath sta.tcl) RUN_LOG_NAME_STEM=1_3_sta

# Whole flow at the layout size, then sign-off timing and the report check
pnr: check-flow
	$(PNR)
	$(MAKE) pnr-check

# A report left by an earlier run must not stand in for this one
pnr-check: check-flow
	rm -f $(PNR_WORK)/reports/$(FLOW_PATH)/6_signoff.rpt
	$(PNR) run RUN_SCRIPT=$(abspath signoff.tcl) RUN_LOG_NAME_STEM=6_signoff
	$(PYTHON) check_pnr.py $(PNR_WORK)/reports/$(FLOW_PATH) $(PNR_WORK)/logs/$(FLOW_PATH)

check-flow:
	@test -f $(FLOW_HOME)/Makefile || \
	  { echo "OpenROAD flow not found, set FLOW_HOME"; exit 1; }

clean:
	rm -rf $(BUILD_DIR)/syn $(PNR_WORK)
