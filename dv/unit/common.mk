# ============================================================================
# common.mk
# Benches of the shared wrappers, on macro models and on flip-flops
# ============================================================================

COMMON_SRCS := -f rtl/models/models.f -f rtl/common/common.f dv/unit/common/tb_common.sv
COMMON_DEPS := dv/unit/common/tb_common.sv rtl/models/fakeregfile_64x64.sv \
               rtl/models/fakeram7_2048x39.sv

BENCHES += common
common_TOP   := tb_common
common_SRCS  := $(COMMON_SRCS)
common_FLAGS := +incdir+rtl/include +define+MACL_MACRO_MODELS
common_DEPS  := $(COMMON_DEPS)
TESTS += common:ram1r1w:1 common:ram1r1w:7 common:collide:3 common:ram1rw:1 common:ram1rw:5 \
         common:fifo:1 common:fifo:9 common:misc:1 common:misc:4

BENCHES += common_flops
common_flops_TOP   := tb_common
common_flops_SRCS  := $(COMMON_SRCS)
common_flops_FLAGS := +incdir+rtl/include
common_flops_DEPS  := $(COMMON_DEPS)
TESTS += common_flops:ram1r1w:2 common_flops:collide:5 common_flops:ram1rw:2
