# ============================================================================
# engine.mk
# Unit benches of the rule update engine
# ============================================================================

ENGINE_TB   := dv/unit/engine/macl_engine_ref_pkg.sv \
               dv/unit/engine/tb_update_engine.sv
ENGINE_SRCS := +incdir+rtl/include rtl/pkg/macl_pkg.sv -f rtl/common/common.f \
               -f rtl/update/update.f $(ENGINE_TB)

# Formal size
BENCHES      += engine
engine_TOP   := tb_update_engine
engine_SRCS  := $(ENGINE_SRCS)
engine_FLAGS := -GRulesPerModule=2 -GV4Strides=3 -GV6Strides=6 -GQueueDepth=4
engine_DEPS  := $(ENGINE_TB)

# Medium size, full stride counts. Its tests run longer than its build, so
# the model is compiled at -O1.
BENCHES          += engine_med
engine_med_TOP   := tb_update_engine
engine_med_SRCS  := $(ENGINE_SRCS)
engine_med_FLAGS := -GRulesPerModule=64 -GV4Strides=34 -GV6Strides=82 -GQueueDepth=4 \
                    -MAKEFLAGS OPT_FAST=-O1
engine_med_DEPS  := $(ENGINE_TB)

ENGINE_DIRECTED := init basic del_wa wr_wa read_mode_write read_supersede four_writes \
                   queue_full probe_share reset_wb reset_rb

TESTS += $(foreach t,$(ENGINE_DIRECTED),engine:$(t):1 engine:$(t):2)
TESTS += engine:random:11 engine:random:12 engine:random:13 engine:random:14
TESTS += engine:random_reset:21 engine:random_reset:22
TESTS += engine_med:basic:2 engine_med:read_supersede:3 engine_med:four_writes:4
TESTS += engine_med:probe_share:5 engine_med:read_mode_write:6 engine_med:reset_wb:7
TESTS += engine_med:random:31 engine_med:random:32 engine_med:random_reset:33
