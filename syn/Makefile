# ============================================================================
# Makefile
# Synthesis and pre-placement timing through the OpenROAD flow
# ============================================================================

# ----------------------------------------------------------------------------
# Locations
# ----------------------------------------------------------------------------
# FLOW_HOME defaults to the flow directory of the OpenROAD flow container.
FLOW_HOME  ?= /OpenROAD-flow-scripts/flow
BUILD      ?= build
BUILD_DIR  := $(if $(filter /%,$(BUILD)),$(BUILD),$(abspath ../$(BUILD)))
WORK       ?= $(BUILD_DIR)/syn
CONFIG     ?= $(abspath config.mk)
NUM_CORES  ?= 4

ORFS       := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CONFIG) WORK_HOME=$(WORK) \
              FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(NUM_CORES)

# Timing reads the slow corner only
STA        := $(ORFS) run CORNERS=WC RUN_SCRIPT=$(abspath sta.tcl) RUN_LOG_NAME_STEM=1_3_sta

# Yosys abc stalls when TMPDIR is long
export TMPDIR := /tmp

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: synth timing check-flow clean

synth: check-flow
	$(ORFS) synth
	$(STA)

timing: check-flow
	$(STA)

check-flow:
	@test -f $(FLOW_HOME)/Makefile || \
	  { echo "OpenROAD flow not found, set FLOW_HOME"; exit 1; }

clean:
	rm -rf $(WORK)
