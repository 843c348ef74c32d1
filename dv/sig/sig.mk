# ============================================================================
# sig.mk
# Signature matcher top-level bench with the reference model
# ============================================================================

SIG_TB_SRCS    := dv/sig/tb/macl_sig_tb_if.sv dv/sig/tb/macl_sig_tb_pkg.sv dv/sig/tb/tb_sig.sv
SIG_TB_INC     := +incdir+dv/sig/tb
SIG_TB_CLASSES := $(wildcard dv/sig/tb/macl_sig_*.svh)
SIG_TB_HDRS    := $(wildcard dv/sig/tb/*.svh dv/sig/tb/tests/*.svh)

BENCHES   += sig
sig_TOP   := tb_sig
sig_SRCS   = -f rtl/sig/sig.f $(SIG_MODEL_PKG) $(SIG_TB_SRCS) \
             $(SIG_MODEL_SRCS)
sig_FLAGS := $(SIG_TB_INC) -Wno-MULTIDRIVEN
sig_DEPS   = $(SIG_MODEL_DEPS) $(SIG_TB_HDRS)

# The gate benches of netlist.mk, which make reads ahead of this file, compile
# the bench package too
sig_layout_FLAGS += $(SIG_TB_INC)
sig_layout_DEPS  += $(SIG_TB_CLASSES)
sig_gate_FLAGS   += $(SIG_TB_INC)
sig_gate_DEPS    += $(SIG_TB_CLASSES)

# Sets, traffic and sequences
TESTS += sig:random_full:101
TESTS += sig:structured_counter:102
TESTS += sig:structured_ascii:103
TESTS += sig:structured_prefix:104
TESTS += sig:lanes:105
TESTS += sig:edges:106
TESTS += sig:suffix:107
TESTS += sig:near_miss:108
TESTS += sig:every_offset:109
TESTS += sig:boundary:110
TESTS += sig:short_packets:111
TESTS += sig:framing:112
TESTS += sig:oversize:113
TESTS += sig:count_saturation:130
TESTS += sig:partial_sets:132
TESTS += sig:garbage_tables:131
TESTS += sig:idle_gaps:114
TESTS += sig:backpressure:115
TESTS += sig:disable_reload:116

# Registers, tables, reset and interrupt
TESTS += sig:busy_traffic:117
TESTS += sig:busy_idle:118
TESTS += sig:readback:119
TESTS += sig:register_errors:120
TESTS += sig:reset_traffic:121
TESTS += sig:reset_first_cycle:122
TESTS += sig:random_init:123
TESTS += sig:random_init:124
TESTS += sig:irq_counters:125
TESTS += sig:stopped_rise:133
TESTS += sig:split_write:134
TESTS += sig:framing_clear:135
TESTS += sig:tbl_cmd_unused:136
TESTS += sig:readback_hold:140
TESTS += sig:readback_reset:141

# Interface rules
TESTS += sig:event_layout:150
TESTS += sig:keep_lanes:151
TESTS += sig:count_zero:152
TESTS += sig:exact_slack:153
TESTS += sig:busy_stopping:154
TESTS += sig:counters_held:155
TESTS += sig:decode_scan:156
TESTS += sig:axi_reset:157
TESTS += sig:stopped_window:158
TESTS += sig:long_packet:159

# Specification probes
TESTS += sig:framing_kinds:160
TESTS += sig:framing_long:161
TESTS += sig:enable_pulse:162
TESTS += sig:enable_race:163
TESTS += sig:axi_overlap:164
TESTS += sig:count_strobes:165
TESTS += sig:record_hold:166

# Targets
TESTS += sig:latency:126
TESTS += sig:throughput:127
TESTS += sig:records:128
TESTS += sig:slack_burst:129

# Soak
TESTS += sig:soak:201
TESTS += sig:soak:202
TESTS += sig:soak:203
TESTS += sig:soak_reset:211
TESTS += sig:soak_reset:212
sig_SRCS += dv/sig/coverage/macl_sig_cover.sv
sig_SRCS += $(SIG_BIND_SRCS)

# Gate bench traffic at capacities 4, 8 and 4, one bucket in classes 0 and 2
BENCHES         += sig_small
sig_small_TOP   := tb_sig_gate
sig_small_SRCS   = -f rtl/sig/sig.f $(SIG_GATE_TB) $(SIG_MODEL_SRCS)
sig_small_FLAGS := -GBeatBytes=2 -GClass0Capacity=4 -GClass1Capacity=8 -GClass2Capacity=4 \
                   $(SIG_TB_INC) -Wno-MULTIDRIVEN
sig_small_DEPS   = $(SIG_GATE_TB) $(SIG_MODEL_DEPS) $(SIG_TB_CLASSES)

TESTS += sig_small:traffic:142
