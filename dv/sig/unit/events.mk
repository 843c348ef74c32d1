# ============================================================================
# events.mk
# Unit benches of the signature event serializer
# ============================================================================

SIG_EVENTS_TB   := dv/sig/unit/events/tb_sig_events.sv
SIG_EVENTS_RTL  := rtl/sig/pkg/macl_sig_pkg.sv rtl/sig/events/macl_sig_record_store.sv \
                   rtl/sig/events/macl_sig_events.sv
SIG_EVENTS_SRCS := +incdir+rtl/include rtl/sig/pkg/macl_sig_pkg.sv -f rtl/common/common.f \
                   -f rtl/sig/events/events.f $(SIG_EVENTS_TB)

# Shipped size
BENCHES          += sig_events
sig_events_TOP   := tb_sig_events
sig_events_SRCS  := $(SIG_EVENTS_SRCS)
sig_events_FLAGS :=
sig_events_DEPS  := $(SIG_EVENTS_TB) $(SIG_EVENTS_RTL)

TESTS += sig_events:basic:1 sig_events:random:2 sig_events:random:3 sig_events:dense:4
TESTS += sig_events:eventless:5 sig_events:latency:6 sig_events:throughput:7
TESTS += sig_events:throughput:8 sig_events:overslack:9 sig_events:saturate:10 sig_events:count_edge:13
TESTS += sig_events:reset:11 sig_events:reset:12

# Formal size, 2-byte beats
BENCHES                += sig_events_small
sig_events_small_TOP   := tb_sig_events
sig_events_small_SRCS  := $(SIG_EVENTS_SRCS)
sig_events_small_FLAGS := -GBeatBytes=2
sig_events_small_DEPS  := $(SIG_EVENTS_TB) $(SIG_EVENTS_RTL)

TESTS += sig_events_small:random:21 sig_events_small:throughput:22
TESTS += sig_events_small:saturate:23 sig_events_small:reset:24
