# ============================================================================
# mutants.mk
# Reduced top-level builds for the mutant runs
# ============================================================================

# Every stride and two 64-rule slices per module. These benches carry no
# tests of their own, and the table names the test of each row.
BENCHES         += top_small
top_small_TOP   := tb_top
top_small_SRCS   = $(top_SRCS)
top_small_FLAGS  = $(top_FLAGS) -GRulesPerModule=128
top_small_DEPS   = $(top_DEPS)

BENCHES         += upd_small
upd_small_TOP   := tb_update
upd_small_SRCS   = $(upd_SRCS)
upd_small_FLAGS  = $(upd_FLAGS) -GRulesPerModule=128
upd_small_DEPS   = $(upd_DEPS)

# ----------------------------------------------------------------------------
# Builds of the mutant run
# ----------------------------------------------------------------------------
# mutants.py sets MUTANT_BUILD on every build of a copy. Every row needs its
# own build and its test runs for seconds, so the C++ compile dominates, and
# it is done at -O0 and without coverage.
ifdef MUTANT_BUILD
SIM_FLAGS += -CFLAGS -O0 --no-coverage-line --no-coverage-user
endif
