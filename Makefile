# ============================================================================
# Makefile
# Lint, simulation, elaboration and synthesis entry points
# ============================================================================

SHELL     := /bin/bash
BUILD     ?= build
JOBS      ?= $(shell nproc)
# A sub-make that runs steps side by side joins the jobserver of a parallel
# make, or else starts one of its own with JOBS slots
SUB_JOBS   = $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

RTL_F     := rtl/macl.f
SIG_F     := rtl/sig/sig.f
MODELS_F  := rtl/models/models.f
WAIVERS   := rtl/lint/verilator_waivers.vlt

# C++ levels. Constructors, initial code and the testbench coroutines take
# gcc minutes per file at -O1 and above but seconds at -O0, so the model is
# compiled at -O0 and the Verilator runtime at -O2. A bench whose tests run
# longer than its build raises OPT_FAST in its own flags. Under a make
# jobserver Verilator passes no -j to its own make, so the compiles of every
# bench share the slots of one parallel make.
SIM_OPT   ?= -O0
SIM_CXX   := -MAKEFLAGS OPT_FAST=$(SIM_OPT) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2

# ccache, where installed, serves the runtime objects that every bench shares
# and the files that a one-line change leaves unchanged. It reads the
# precompiled headers only with -fpch-preprocess and these sloppiness options,
# and the base folder makes the absolute paths of a tree copy match.
ifneq ($(shell command -v ccache 2> /dev/null),)
SIM_CXX   += -MAKEFLAGS OBJCACHE=ccache -CFLAGS -fpch-preprocess
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_BASEDIR    := $(CURDIR)
endif

# Simulation: random initial state, assertions on, line, branch and user
# coverage written by every test run
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -O3 \
             --coverage-line --coverage-user dv/coverage/coverage.vlt \
             --output-split 20000 -j $(JOBS) $(SIM_CXX)

# A mutant row rebuilds its whole bench after a one-line change, and ccache
# serves every C++ file that the change leaves alone. Verilator's grouping of
# files per build job, and its DFG pass, which numbers temporaries across the
# model header, would make every file miss. Without the pass the matcher's
# model is three times larger and its tests run about 10 % slower.
ifdef MUTANT_BUILD
SIM_FLAGS += --output-groups 0 -fno-dfg
endif

.PHONY: all lint test coverage elab synth pnr mutants clean
all: lint test elab

# ----------------------------------------------------------------------------
# Benches and tests
# ----------------------------------------------------------------------------
# Each dv fragment appends a bench name to BENCHES, sets <bench>_TOP,
# <bench>_SRCS, <bench>_FLAGS and appends bench:test:seed triples to TESTS.
# BIND_SRCS collects checker modules bound into every top-level bench.
BENCHES   :=
TESTS     :=
BIND_SRCS :=
OFFLINE_TESTS :=
NOCOV_TESTS :=
include $(sort $(wildcard dv/*.mk dv/*/*.mk dv/*/*/*.mk))

define BENCH_RULES
$(BUILD)/sim/$(1)/V$($(1)_TOP): $$(shell cat $(RTL_F) rtl/*/*.f rtl/sig/*/*.f 2>/dev/null | grep -v '^[-+]') $$(filter-out -% +%,$$($(1)_SRCS)) $$($(1)_DEPS)
	@mkdir -p $(BUILD)/sim/$(1)
	$(VERILATOR) $(SIM_FLAGS) $$($(1)_FLAGS) --top-module $($(1)_TOP) \
	  --Mdir $(BUILD)/sim/$(1) -o V$($(1)_TOP) $$($(1)_SRCS) > $(BUILD)/sim/$(1)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/sim/$(1)/build.log; exit 1)
bench-$(1): $(BUILD)/sim/$(1)/V$($(1)_TOP)
endef
$(foreach b,$(BENCHES),$(eval $(call BENCH_RULES,$(b))))

# One target per test, run-<bench>.<test>.<seed>, which starts once its own
# bench is built. OFFLINE_TESTS run from their own targets outside make test.
define TEST_RULE
.PHONY: run-$(subst :,.,$(1))
run-$(subst :,.,$(1)): bench-$(firstword $(subst :, ,$(1)))
	@BUILD=$(BUILD) dv/scripts/run_tests.sh --run $(1)
endef
$(foreach t,$(sort $(TESTS) $(OFFLINE_TESTS)),$(eval $(call TEST_RULE,$(t))))

# Run a subset with: make test TESTS_FILTER=<regex>
TESTS_FILTER ?= .
test:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_tests.sh "$(TESTS_FILTER)" $(TESTS)

# Merges the data files of the last `make test`, one per test of TESTS
# except those of NOCOV_TESTS, which write none by design
coverage:
	@dv/coverage/coverage.py --build $(BUILD) --no-data "$(NOCOV_TESTS)" $(TESTS)

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped file list, C syntax of the
# register header that no test includes
# ----------------------------------------------------------------------------
# Each step is a target of its own, so that a parallel make runs them side by
# side.
LINT_STEPS := lint-top-verilator lint-top-slang lint-regfile-verilator lint-ram-verilator \
              lint-models-slang lint-sig-verilator lint-sig-slang lint-sig-header
.PHONY: $(LINT_STEPS)
lint: $(LINT_STEPS)

lint-top-verilator:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(RTL_F) --top-module macl_top
lint-top-slang:
	$(SLANG) -q --top macl_top -f $(RTL_F)
lint-regfile-verilator:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) +incdir+rtl/include -f $(MODELS_F) --top-module fakeregfile_64x64
lint-ram-verilator:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) +incdir+rtl/include -f $(MODELS_F) --top-module fakeram7_2048x39
lint-models-slang:
	$(SLANG) -q -I rtl/include -f $(MODELS_F)
lint-sig-verilator:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(SIG_F) --top-module macl_sig_top
lint-sig-slang:
	$(SLANG) -q --top macl_sig_top -f $(SIG_F)
lint-sig-header:
	$(CC) -std=c99 -Wall -Wextra -Wpedantic -Werror -fsyntax-only -x c sw/macl_sig_regs.h

# ----------------------------------------------------------------------------
# Elaboration in Yosys: shipped and formal-size builds of both blocks
# ----------------------------------------------------------------------------
ELAB_STEPS := elab-top-formal elab-top-shipped elab-sig-formal elab-sig-shipped
.PHONY: $(ELAB_STEPS)
elab: $(ELAB_STEPS)

elab-top-formal:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/formal.log -c syn/elab.tcl -- macl_top formal
elab-top-shipped:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/shipped.log -c syn/elab.tcl -- macl_top shipped
elab-sig-formal:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/sig_formal.log -c syn/elab.tcl -- macl_sig_top formal
elab-sig-shipped:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/sig_shipped.log -c syn/elab.tcl -- macl_sig_top shipped

# ----------------------------------------------------------------------------
# Synthesis and timing (OpenROAD flow, ASAP7), outside CI
# ----------------------------------------------------------------------------
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

mutants:
	dv/scripts/mutants.py run

clean:
	rm -rf $(BUILD)

print-top-%:
	@echo $($*_TOP)
