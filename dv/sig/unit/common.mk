# ============================================================================
# common.mk
# Code shared by the signature unit benches
# ============================================================================

SIG_UNIT_COMMON_DIR   := dv/sig/unit/common
SIG_UNIT_COMMON       := $(SIG_UNIT_COMMON_DIR)/tb_sig_unit_verdict.sv
SIG_LOOKUP_BENCH_INCS := $(SIG_UNIT_COMMON_DIR)/tb_sig_lookup_top.svh \
                         $(SIG_UNIT_COMMON_DIR)/tb_sig_lookup_bench.svh
