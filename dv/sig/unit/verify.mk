# ============================================================================
# verify.mk
# Unit bench of the signature verify unit, on flip-flops and macro models
# ============================================================================

SIG_VERIFY_TB   := $(SIG_UNIT_COMMON) dv/sig/unit/verify/tb_sig_verify_harness.sv \
                   dv/sig/unit/verify/tb_sig_verify.sv
SIG_VERIFY_SRCS := +incdir+rtl/include +incdir+$(SIG_UNIT_COMMON_DIR) rtl/sig/pkg/macl_sig_pkg.sv \
                   $(SIG_LOOKUP_BIND_SRCS) -f rtl/common/common.f -f rtl/sig/verify/verify.f \
                   $(SIG_VERIFY_TB)

BENCHES          += sig_verify
sig_verify_TOP   := tb_sig_verify
sig_verify_SRCS  := $(SIG_VERIFY_SRCS)
sig_verify_FLAGS :=
sig_verify_DEPS  := $(SIG_VERIFY_TB) $(SIG_LOOKUP_BENCH_INCS)

TESTS += sig_verify:sweep:1 sig_verify:random:2 sig_verify:random:3 sig_verify:readback:4
TESTS += sig_verify:reset:5

# The shipped entry tables tile several macros side by side
BENCHES                += sig_verify_macro
sig_verify_macro_TOP   := tb_sig_verify
sig_verify_macro_SRCS  := -f rtl/models/models.f $(SIG_VERIFY_SRCS)
sig_verify_macro_FLAGS := +define+MACL_MACRO_MODELS
sig_verify_macro_DEPS  := $(SIG_VERIFY_TB) $(SIG_LOOKUP_BENCH_INCS) rtl/models/fakeram7_2048x39.sv

TESTS += sig_verify_macro:sweep:11 sig_verify_macro:random:12 sig_verify_macro:readback:13
