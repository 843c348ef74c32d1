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

# ----------------------------------------------------------------------------
# Equivalence proofs of signature matcher rows at the ports
# ----------------------------------------------------------------------------
# Each s*.sby proof in dv/sig/mutants/eqy compares a copy of the RTL with its
# row applied against the unmutated tree. The copy and the file lists of both
# trees go to the build folder. make mutants runs the proofs before the rows
# and stops when one fails. The rows of these proofs name the unit test that
# kills them. A row that names its sby proof is run by mutants.py instead.
SIG_MUTANT_TABLE  := dv/sig/mutants/mutants.tsv
SIG_PROOF_ROWS    := $(shell awk -F'\t' '$$6 ~ /^sby:/ { print $$1 }' $(SIG_MUTANT_TABLE))
SIG_PORT_PROOFS   := $(filter-out $(SIG_PROOF_ROWS), \
                       $(basename $(notdir $(wildcard dv/sig/mutants/eqy/s*.sby))))
PORT_PROOF_OUT     = $(abspath $(BUILD))/mutants/port_proofs
PORT_PROOF_TIMEOUT ?= 900

.PHONY: mutant-port-proofs
mutant-port-proofs: $(addprefix mutant-port-proof-,$(SIG_PORT_PROOFS))
	@passed=$$(cat $(addprefix $(PORT_PROOF_OUT)/,$(addsuffix .status,$(SIG_PORT_PROOFS))) \
	    2> /dev/null | grep -c '^PASS'); \
	  failed=$$(( $(words $(SIG_PORT_PROOFS)) - passed )); \
	  echo "port proofs: $$passed passed, $$failed failed"; \
	  [ $$failed -eq 0 ]

mutants: mutant-port-proofs

# Nested file lists expanded to absolute paths, as the proofs read two trees
define expand_list
expand() { for entry in $$(cat $$2/$$1); do case $$entry in -f) ;; \
  *.f) expand $$entry $$2 ;; +incdir+*) echo "+incdir+$$2/$${entry#+incdir+}" ;; \
  *) echo "$$2/$$entry" ;; esac; done; }
endef

mutant-port-proof-%: dv/sig/mutants/eqy/%.sby $(SIG_MUTANT_TABLE)
	@out=$(PORT_PROOF_OUT)/$*; rm -rf $$out $$out.status; mkdir -p $$out; cp -r rtl $$out/; \
	  file=$$(awk -F'\t' -v id=$* '$$1 == id { print $$2 }' $(SIG_MUTANT_TABLE)); \
	  awk -F'\t' -v id=$* 'NR == FNR { if ($$1 == id) { line = $$3; old = $$4; new = $$5 } next } \
	    FNR == line { if ($$0 != old) exit 1; $$0 = new } { print }' \
	    $(SIG_MUTANT_TABLE) $$file > $$out/$$file \
	    || { echo "GONE $* (old text not at its line)" | tee $(PORT_PROOF_OUT)/$*.status; exit 0; }; \
	  $(expand_list); \
	  expand $(SIG_F) $(CURDIR) > $$out/gold.f; \
	  expand $(SIG_F) $$out > $$out/gate.f; \
	  sed -e "s|@ROOT@|$(CURDIR)|g" -e "s|@GOLD_F@|$$out/gold.f|g" -e "s|@GATE_F@|$$out/gate.f|g" \
	    $< > $$out/proof.sby; \
	  start=$$(date +%s); \
	  TMPDIR=/tmp timeout $(PORT_PROOF_TIMEOUT) $(SBY) -f --prefix $$out/proof $$out/proof.sby \
	    > $$out/proof.log 2>&1; \
	  rc=$$?; secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ]; then echo "PASS $* equivalent at the ports ($$secs s)"; \
	  else echo "FAIL $* (rc $$rc, $$secs s, see $$out/proof.log)"; fi \
	  | tee $(PORT_PROOF_OUT)/$*.status
