# ============================================================================
# reduce.mk
# Unit benches of the match-vector reduction
# ============================================================================

REDUCE_TB := dv/unit/reduce/tb_prio_enc_harness.sv \
             dv/unit/reduce/tb_reduce_harness.sv \
             dv/unit/reduce/tb_match_reduce.sv
REDUCE_INC := dv/unit/reduce/tb_reduce_random.svh

# Reduced size with both stride-group layouts, and the encoders alone
BENCHES      += reduce
reduce_TOP   := tb_match_reduce
reduce_SRCS  := rtl/pkg/macl_pkg.sv -f rtl/reduce/reduce.f $(REDUCE_TB)
reduce_FLAGS := +incdir+rtl/include -GRulesPerModule=64 -GV4Strides=3 -GV6Strides=6 -GWideV6Strides=8 \
                -GWithPrioEnc=1
reduce_DEPS  := $(REDUCE_TB) $(REDUCE_INC)

# Shipped size
BENCHES           += reduce_full
reduce_full_TOP   := tb_match_reduce
reduce_full_SRCS  := $(reduce_SRCS)
reduce_full_FLAGS := +incdir+rtl/include -GRulesPerModule=1024 -GV4Strides=34 -GV6Strides=82 -GWideV6Strides=0 \
                     -GWithPrioEnc=0
reduce_full_DEPS  := $(REDUCE_TB) $(REDUCE_INC)

TESTS += reduce:empty:1 reduce:single:1 reduce:many:2 reduce:modes:3 reduce:valid:4
TESTS += reduce:search_flush:5 reduce:masks:6 reduce:probe:7
TESTS += reduce:random:11 reduce:random:12 reduce:random:13
TESTS += reduce:reset:21 reduce:reset:22
TESTS += reduce:prio_single:1 reduce:prio_random:31 reduce:prio_reset:32
TESTS += reduce_full:single:1 reduce_full:masks:41 reduce_full:probe:42
TESTS += reduce_full:random:43 reduce_full:reset:44
