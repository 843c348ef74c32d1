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

# make pnr lays out each unit alone, PNR_JOBS at a time
PNR_JOBS   ?= 3

# make synth and make pnr with TOP=sig take the signature matcher instead of
# the classifier
TOP        ?= acl
ifeq ($(TOP),sig)
TOP_VARS   := DESIGN_NAME=macl_sig_top DESIGN_NICKNAME=macl_sig
STA_TCL    := $(abspath sta_sig.tcl)
UNITS      ?= macl_sig_frontend macl_sig_csr macl_sig_index macl_sig_verify \
              macl_sig_events macl_sig_hash
PNR_WORK   ?= $(BUILD_DIR)/pnr_sig
else ifeq ($(TOP),acl)
TOP_VARS   :=
STA_TCL    := $(abspath sta.tcl)
UNITS      ?= macl_key_frontend macl_range_bank macl_stride_bank macl_match_reduce \
              macl_resolver macl_update_engine macl_csr
else
$(error TOP must be acl or sig)
endif
PNR_WORK   ?= $(BUILD_DIR)/pnr

# The flow is not safe to run with -j or -k, so it gets no make flags of ours
FLOW       := MAKEFLAGS= $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CONFIG) FLOW_HOME=$(FLOW_HOME) \
              NUM_CORES=$(NUM_CORES)
ORFS       := $(FLOW) WORK_HOME=$(WORK) SIZE=$(SIZE) $(TOP_VARS)
UNIT_FLOW   = $(FLOW) WORK_HOME=$(PNR_WORK)/$(1) SIZE=layout DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1)

# Yosys abc stalls when TMPDIR is long
export TMPDIR := /tmp

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: synth timing pnr pnr-units check-flow clean

synth: check-flow
	$(ORFS) synth
	$(MAKE) timing

timing: check-flow
	$(ORFS) run RUN_SCRIPT=$(STA_TCL) RUN_LOG_NAME_STEM=1_3_sta

# Whole flow of every unit at the layout size, then sign-off timing. The
# check reads every unit, so a unit that failed in the flow fails it too.
pnr: check-flow
	-$(MAKE) -k -j$(PNR_JOBS) pnr-units
	$(PYTHON) check_pnr.py $(PNR_WORK) $(UNITS)

pnr-units: $(addprefix pnr-,$(UNITS))

# A report left by an earlier run must not stand in for this one
pnr-%: check-flow
	mkdir -p $(PNR_WORK)
	rm -f $(PNR_WORK)/$*/reports/asap7/$*/base/6_signoff.rpt
	$(call UNIT_FLOW,$*) > $(PNR_WORK)/$*.log 2>&1 || (tail -20 $(PNR_WORK)/$*.log; exit 1)
	$(call UNIT_FLOW,$*) run RUN_SCRIPT=$(abspath signoff.tcl) RUN_LOG_NAME_STEM=6_signoff \
	  >> $(PNR_WORK)/$*.log 2>&1

check-flow:
	@test -f $(FLOW_HOME)/Makefile || \
	  { echo "OpenROAD flow not found, set FLOW_HOME"; exit 1; }

clean:
	rm -rf $(BUILD_DIR)/syn $(PNR_WORK)
