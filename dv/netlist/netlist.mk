# ============================================================================
# netlist.mk
# Gate-level tests of the synthesized top
# ============================================================================

# The top netlist of make synth SIZE=layout by default. NETLIST may name any
# other macl_top netlist of the layout size.
FLOW_HOME      ?= /OpenROAD-flow-scripts/flow
IVERILOG       ?= iverilog
VVP            ?= vvp
NETLIST        ?= $(BUILD)/syn/layout/results/asap7/macl/base/1_2_yosys.v
NETLIST_SEED   ?= 41

CELL_DIR       := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS     = $(wildcard $(CELL_DIR)/*RVT*.v) $(CELL_DIR)/empty.v
FLOP_MODELS    := $(wildcard dv/netlist/DFF*_ASAP7_75t_R.v)
MACRO_MODELS   := rtl/models/fakeregfile_64x64.sv rtl/models/fakeram7_2048x39.sv
GATE_TOP       := $(BUILD)/netlist/macl_top.v

# Layout size as synthesized, from name and value pairs
LAYOUT_PARAMS  := $(shell sed -n 's/^LAYOUT_PARAMS_macl_top *= *//p' syn/config.mk)
LAYOUT_G       := $(shell echo $(LAYOUT_PARAMS) | \
                    awk '{for (i = 1; i < NF; i += 2) printf "-G%s=%s ", $$i, $$(i + 1)}')
LAYOUT_DECL    := $(shell echo $(LAYOUT_PARAMS) | \
                    awk '{for (i = 1; i < NF; i += 2) printf "%sparameter %s = %s", (i > 1 ? ", " : ""), $$i, $$(i + 1)}')

# ----------------------------------------------------------------------------
# Netlist with the parameter list of the RTL top
# ----------------------------------------------------------------------------
$(NETLIST):
	@echo "netlist $@ not found, run make synth SIZE=layout with the same BUILD or set NETLIST"; exit 1

# The flow writes macl_top without parameters. Benches set the size on their
# instance, so the layout size is declared on the netlist module and ignored.
$(GATE_TOP): $(NETLIST) syn/config.mk
	@test -f $(CELL_DIR)/empty.v || { echo "ASAP7 cell models not found, set FLOW_HOME"; exit 1; }
	@mkdir -p $(@D)
	sed -E 's/^module macl_top *\(/module macl_top #($(LAYOUT_DECL)) (/' $< > $@
	@grep -q '^module macl_top #(' $@ || { echo "no macl_top module in $<"; exit 1; }

# ----------------------------------------------------------------------------
# Update bench on the netlist (Verilator)
# ----------------------------------------------------------------------------
# The platform's flop models are replaced by plain ones, because Verilator
# does not build their UDP tables at this size. The cell models carry specify
# blocks and 1ns/10ps time units.
BENCHES   += gate
gate_TOP  := tb_update
gate_SRCS  = +define+MACL_NETLIST rtl/pkg/macl_pkg.sv rtl/update/macl_update_pkg.sv \
             $(MACRO_MODELS) $(foreach model,$(CELL_MODELS),$(if $(findstring _SEQ_,$(model)),,$(model))) $(FLOP_MODELS) \
             $(GATE_TOP) $(UPD_NETLIST_TB) $(abspath $(UPD_C)) \
             -CFLAGS -I$(abspath sw) -CFLAGS -I$(abspath dv/model)
gate_FLAGS = +incdir+rtl/include $(LAYOUT_G) -Wno-SPECIFYIGN -Wno-MULTIDRIVEN \
             --timescale 1ns/1ps --output-split-cfuncs 5000
gate_DEPS  = $(UPD_NETLIST_TB) $(wildcard dv/tb/*.svh) $(UPD_C) dv/model/macl_model.h sw/macl_regs.h

# ----------------------------------------------------------------------------
# Reset from X (Icarus)
# ----------------------------------------------------------------------------
$(BUILD)/netlist/reset_x.vvp: dv/netlist/tb_reset_x.sv $(MACRO_MODELS) $(GATE_TOP)
	$(IVERILOG) -g2012 -Irtl/include -s tb_reset_x -o $@ $^ $(CELL_MODELS) \
	  > $(BUILD)/netlist/reset_x_build.log 2>&1 || (tail -20 $(BUILD)/netlist/reset_x_build.log; exit 1)

.PHONY: netlist netlist-reset netlist-update
netlist: netlist-reset netlist-update

netlist-reset: $(BUILD)/netlist/reset_x.vvp
	$(VVP) -n $< > $(BUILD)/netlist/reset_x.log 2>&1; status=$$?; cat $(BUILD)/netlist/reset_x.log; \
	  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/netlist/reset_x.log && \
	  ! grep -q '^ERROR' $(BUILD)/netlist/reset_x.log

OFFLINE_TESTS += gate:netlist:$(NETLIST_SEED)

netlist-update: $(GATE_TOP)
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_tests.sh . gate:netlist:$(NETLIST_SEED)
