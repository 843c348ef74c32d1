# ============================================================================
# formal.mk
# SymbiYosys proofs and the checker bound into the benches
# ============================================================================

BIND_SRCS += dv/formal/macl_fv_pkg.sv dv/formal/macl_order_sva.sv

SBY            ?= sby
FORMAL_OUT      = $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
# A work directory that sby leaves next to its file holds a copy named
# config.sby, which must not run as a second proof.
FORMAL_SBY     := $(sort $(shell find dv/formal -name '*.sby' ! -name config.sby))

# Folders that must hold at least one proof each
FORMAL_DIRS    := dv/formal dv/formal/atomicity

# The longest proofs start first, ahead of the rest in file order. Entries
# may be patterns, such as the matcher's hash proofs, one per lane and class.
FORMAL_FIRST   := dv/formal/atomicity/macl_atomicity_lookup.sby \
                  dv/sig/formal/lookup/hash_%.sby \
                  dv/formal/atomicity/macl_atomicity.sby \
                  dv/formal/atomicity/macl_atomicity_state_cover.sby \
                  dv/formal/atomicity/atomicity_slice_cover.sby \
                  dv/formal/atomicity/atomicity_slice_match.sby \
                  dv/formal/atomicity/macl_atomicity_state.sby \
                  dv/formal/atomicity/macl_atomicity_doorbell.sby \
                  dv/formal/atomicity/atomicity_slice_match_pipe.sby
FORMAL_ORDER    = $(foreach first,$(FORMAL_FIRST),$(filter $(first),$(FORMAL_SBY))) \
                  $(filter-out $(FORMAL_FIRST),$(FORMAL_SBY))

# ----------------------------------------------------------------------------
# Every proof under dv/formal, one PASS or FAIL line each
# ----------------------------------------------------------------------------
# A proof passes only when sby exits 0, so a failed, undecided, timed-out or
# crashed run fails the target. Each proof is a target of a sub-make, whose
# slots sby shares with its own engines.
.PHONY: formal
formal:
	@rm -rf $(FORMAL_OUT)
	@mkdir -p $(FORMAL_OUT)
	@for dir in $(FORMAL_DIRS); do \
	  ls $$dir/*.sby > /dev/null 2>&1 || echo "FAIL $$dir (no .sby file)"; \
	done | tee $(FORMAL_OUT)/summary.txt
	@$(MAKE) --no-print-directory $(SUB_JOBS) $(addprefix prove/,$(FORMAL_ORDER))
	@passed=$$(grep -c '^PASS' $(FORMAL_OUT)/summary.txt); \
	  failed=$$(grep -c '^FAIL' $(FORMAL_OUT)/summary.txt); \
	  echo "$$passed passed, $$failed failed"; \
	  [ $$failed -eq 0 ] && [ $$passed -eq $(words $(FORMAL_SBY)) ]

# One proof, named by its path below dv/formal with / as _
prove/%.sby:
	@name=$$(echo $*.sby | sed "s|^dv/formal/||; s|\.sby$$||; s|/|_|g"); \
	  start=$$(date +%s); \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_OUT)/$$name $*.sby \
	    > $(FORMAL_OUT)/$$name.log 2>&1; \
	  rc=$$?; secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ]; then echo "PASS $$name ($$secs s)"; \
	  else echo "FAIL $$name (rc $$rc, $$secs s, see $(FORMAL_OUT)/$$name.log)"; fi \
	  | tee -a $(FORMAL_OUT)/summary.txt
