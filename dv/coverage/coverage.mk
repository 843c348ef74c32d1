# ============================================================================
# coverage.mk
# Cover points bound into the top-level benches
# ============================================================================

BIND_SRCS += dv/coverage/macl_cover.sv
