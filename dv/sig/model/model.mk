# ============================================================================
# model.mk
# Signature model sources and their offline self-test
# ============================================================================

SIG_MODEL_DIR  := dv/sig/model
SIG_MODEL_PKG  := $(SIG_MODEL_DIR)/macl_sig_model_pkg.sv
SIG_MODEL_SRCS := $(SIG_MODEL_DIR)/macl_sig_model.c \
                  $(SIG_MODEL_DIR)/macl_sig_builder.c \
                  $(SIG_MODEL_DIR)/macl_sig_index_check.c
SIG_MODEL_DEPS := $(SIG_MODEL_DIR)/macl_sig_model.h

# ----------------------------------------------------------------------------
# Self-test, compiled with gcc and started by the test runner
# ----------------------------------------------------------------------------
# The runner passes simulator arguments, which the program ignores. It writes
# no coverage data, so make coverage is told not to expect a file from it.
SIG_CC         ?= gcc
SIG_CFLAGS     := -O2 -std=gnu11 -Wall -Wextra
sig_model_TOP  := sig_model_test

$(BUILD)/sim/sig_model/Vsig_model_test: $(SIG_MODEL_SRCS) $(SIG_MODEL_DEPS) \
                                        $(SIG_MODEL_DIR)/model_test.c sw/macl_sig_regs.h
	@mkdir -p $(dir $@)
	$(SIG_CC) $(SIG_CFLAGS) -I$(SIG_MODEL_DIR) -Isw -o $@ $(SIG_MODEL_SRCS) $(SIG_MODEL_DIR)/model_test.c

.PHONY: bench-sig_model sig-model-test
bench-sig_model: $(BUILD)/sim/sig_model/Vsig_model_test

TESTS       += sig_model:selftest:1
NOCOV_TESTS += sig_model:selftest:1

sig-model-test:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_tests.sh . sig_model:selftest:1
