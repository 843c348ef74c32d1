# ============================================================================
# netlist.mk
# Signature matcher tests at the layout size, RTL and netlist
# ============================================================================

# The matcher netlist of make synth TOP=sig SIZE=layout by default
FLOW_HOME          ?= /OpenROAD-flow-scripts/flow
IVERILOG           ?= iverilog
VVP                ?= vvp
SIG_NETLIST        ?= $(BUILD)/syn/layout/results/asap7/macl_sig/base/1_2_yosys.v
SIG_GATE_SEEDS     ?= 60 61 62

SIG_CELL_DIR        = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
SIG_CELL_MODELS     = $(wildcard $(SIG_CELL_DIR)/*RVT*.v) $(SIG_CELL_DIR)/empty.v
SIG_FLOP_MODELS    := $(wildcard dv/netlist/DFF*_ASAP7_75t_R.v)
SIG_MACRO_MODELS   := rtl/models/fakeregfile_64x64.sv rtl/models/fakeram7_2048x39.sv
SIG_GATE_TOP       := $(BUILD)/netlist/macl_sig_top.v

# Layout size as synthesized, name and value pairs over continued lines
SIG_LAYOUT_PARAMS  := $(shell sed -e ':join' -e '/\\$$/{N;s/\\\n//;b join' -e '}' syn/config_sig.mk | \
                        sed -n 's/^LAYOUT_PARAMS_macl_sig_top *= *//p')
SIG_LAYOUT_G       := $(shell echo $(SIG_LAYOUT_PARAMS) | \
                        awk '{for (i = 1; i < NF; i += 2) printf "-G%s=%s ", $$i, $$(i + 1)}')
SIG_LAYOUT_P       := $(shell echo $(SIG_LAYOUT_PARAMS) | \
                        awk '{for (i = 1; i < NF; i += 2) printf "-Ptb_sig_reset_x.%s=%s ", $$i, $$(i + 1)}')
SIG_LAYOUT_DECL    := $(shell echo $(SIG_LAYOUT_PARAMS) | \
                        awk '{for (i = 1; i < NF; i += 2) printf "%sparameter %s = %s", (i > 1 ? ", " : ""), $$i, $$(i + 1)}')

SIG_GATE_TB         = $(SIG_MODEL_PKG) dv/sig/tb/macl_sig_tb_if.sv dv/sig/tb/macl_sig_tb_pkg.sv \
                      dv/sig/netlist/tb_sig_gate.sv

# ----------------------------------------------------------------------------
# Traffic bench on the RTL top at the layout size, part of make test
# ----------------------------------------------------------------------------
BENCHES          += sig_layout
sig_layout_TOP   := tb_sig_gate
sig_layout_SRCS   = -f rtl/sig/sig.f $(SIG_GATE_TB) $(SIG_MODEL_SRCS)
sig_layout_FLAGS  = $(SIG_LAYOUT_G) -Wno-MULTIDRIVEN
sig_layout_DEPS   = $(SIG_GATE_TB) $(SIG_MODEL_DEPS) syn/config_sig.mk

TESTS            += $(foreach seed,$(SIG_GATE_SEEDS),sig_layout:traffic:$(seed))

# ----------------------------------------------------------------------------
# Netlist with the parameter list of the RTL top
# ----------------------------------------------------------------------------
$(SIG_NETLIST):
	@echo "netlist $@ not found, run make synth TOP=sig SIZE=layout with the same BUILD or set SIG_NETLIST"; exit 1

# The flow writes macl_sig_top without parameters. The layout size is
# declared on it so that benches can name it, and it changes nothing.
$(SIG_GATE_TOP): $(SIG_NETLIST) syn/config_sig.mk
	@test -f $(SIG_CELL_DIR)/empty.v || { echo "ASAP7 cell models not found, set FLOW_HOME"; exit 1; }
	@test -n "$(SIG_LAYOUT_PARAMS)" || { echo "no LAYOUT_PARAMS_macl_sig_top in syn/config_sig.mk"; exit 1; }
	@mkdir -p $(@D)
	sed -E 's/^module macl_sig_top *\(/module macl_sig_top #($(SIG_LAYOUT_DECL)) (/' $< > $@
	@grep -q '^module macl_sig_top #(' $@ || { echo "no macl_sig_top module in $<"; exit 1; }

# ----------------------------------------------------------------------------
# Traffic bench on the netlist (Verilator)
# ----------------------------------------------------------------------------
# Plain flop models stand in for the platform's UDP tables, as in the
# classifier's gate bench.
BENCHES          += sig_gate
sig_gate_TOP     := tb_sig_gate
sig_gate_SRCS     = rtl/sig/pkg/macl_sig_pkg.sv $(SIG_MACRO_MODELS) \
                    $(foreach model,$(SIG_CELL_MODELS),$(if $(findstring _SEQ_,$(model)),,$(model))) \
                    $(SIG_FLOP_MODELS) $(SIG_GATE_TOP) $(SIG_GATE_TB) $(SIG_MODEL_SRCS)
sig_gate_FLAGS    = +incdir+rtl/include $(SIG_LAYOUT_G) -Wno-SPECIFYIGN -Wno-MULTIDRIVEN \
                    --timescale 1ns/1ps --output-split-cfuncs 5000
sig_gate_DEPS     = $(SIG_GATE_TB) $(SIG_MODEL_DEPS)

OFFLINE_TESTS    += $(foreach seed,$(SIG_GATE_SEEDS),sig_gate:traffic:$(seed))

# ----------------------------------------------------------------------------
# Reset from X on the netlist (Icarus)
# ----------------------------------------------------------------------------
$(BUILD)/netlist/sig_reset_x.vvp: dv/sig/netlist/tb_sig_reset_x.sv $(SIG_MACRO_MODELS) $(SIG_GATE_TOP)
	$(IVERILOG) -g2012 -Irtl/include -s tb_sig_reset_x $(SIG_LAYOUT_P) -o $@ $^ $(SIG_CELL_MODELS) \
	  > $(BUILD)/netlist/sig_reset_x_build.log 2>&1 || (tail -20 $(BUILD)/netlist/sig_reset_x_build.log; exit 1)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: netlist-sig netlist-sig-reset netlist-sig-layout netlist-sig-traffic
netlist: netlist-sig
netlist-sig: netlist-sig-reset netlist-sig-layout netlist-sig-traffic

netlist-sig-reset: $(BUILD)/netlist/sig_reset_x.vvp
	$(VVP) -n $< > $(BUILD)/netlist/sig_reset_x.log 2>&1; status=$$?; cat $(BUILD)/netlist/sig_reset_x.log; \
	  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/netlist/sig_reset_x.log && \
	  ! grep -q '^ERROR' $(BUILD)/netlist/sig_reset_x.log

netlist-sig-layout:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_tests.sh . \
	  $(foreach seed,$(SIG_GATE_SEEDS),sig_layout:traffic:$(seed))

netlist-sig-traffic: $(SIG_GATE_TOP)
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_tests.sh . \
	  $(foreach seed,$(SIG_GATE_SEEDS),sig_gate:traffic:$(seed))
