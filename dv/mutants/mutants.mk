# ============================================================================
# mutants.mk
# Reduced top-level builds for the mutant runs
# ============================================================================

# Every stride and two 64-rule slices per module. These benches carry no
# tests of their own, and mutants.py names the test of each row.

# Compiled at -O0, because every row needs its own build and the tests at
# this size run for seconds, so the C++ compile dominates.
MUTANT_CFLAGS := -CFLAGS -O0

BENCHES         += top_small
top_small_TOP   := tb_top
top_small_SRCS   = $(top_SRCS)
top_small_FLAGS  = $(top_FLAGS) -GRulesPerModule=128 $(MUTANT_CFLAGS)
top_small_DEPS   = $(top_DEPS)

BENCHES         += upd_small
upd_small_TOP   := tb_update
upd_small_SRCS   = $(upd_SRCS)
upd_small_FLAGS  = $(upd_FLAGS) -GRulesPerModule=128 $(MUTANT_CFLAGS)
upd_small_DEPS   = $(upd_DEPS)
