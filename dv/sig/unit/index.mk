# ============================================================================
# index.mk
# Unit bench of the signature index, shipped and formal sizes together
# ============================================================================

SIG_INDEX_TB := $(SIG_UNIT_COMMON) dv/sig/unit/index/tb_sig_index_harness.sv \
                dv/sig/unit/index/tb_sig_index.sv

BENCHES          += sig_index
sig_index_TOP    := tb_sig_index
sig_index_SRCS   := +incdir+rtl/include +incdir+$(SIG_UNIT_COMMON_DIR) rtl/sig/pkg/macl_sig_pkg.sv \
                    $(SIG_LOOKUP_BIND_SRCS) -f rtl/common/common.f -f rtl/sig/index/index.f \
                    $(SIG_INDEX_TB)
sig_index_FLAGS  :=
sig_index_DEPS   := $(SIG_INDEX_TB) $(SIG_LOOKUP_BENCH_INCS)

TESTS += sig_index:spec_vector:1 sig_index:random:2 sig_index:random:3 sig_index:counts:4
TESTS += sig_index:readback:5 sig_index:latency:6 sig_index:reset:7 sig_index:reset:8
