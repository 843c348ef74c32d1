# ============================================================================
# formal.mk
# SymbiYosys proofs and the checker bound into the benches
# ============================================================================

BIND_SRCS += dv/formal/macl_order_sva.sv

SBY            ?= sby
FORMAL_OUT      = $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_SBY     := $(sort $(shell find dv/formal -name '*.sby'))

# ----------------------------------------------------------------------------
# Every proof under dv/formal, one PASS or FAIL line each
# ----------------------------------------------------------------------------
# A proof passes only when sby exits 0, so a failed, undecided, timed-out or
# crashed run fails the target.
.PHONY: formal
formal:
	@rm -rf $(FORMAL_OUT)
	@mkdir -p $(FORMAL_OUT)
	@if [ -z "$(FORMAL_SBY)" ]; then echo "FAIL formal (no .sby file found)"; exit 1; fi
	@printf '%s\n' $(FORMAL_SBY) | xargs -P $(JOBS) -I{} sh -c ' \
	  name=$$(echo {} | sed "s|^dv/formal/||; s|\.sby$$||; s|/|_|g"); \
	  start=$$(date +%s); \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_OUT)/$$name {} \
	    > $(FORMAL_OUT)/$$name.log 2>&1; \
	  rc=$$?; secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ]; then echo "PASS $$name ($$secs s)"; \
	  else echo "FAIL $$name (rc $$rc, $$secs s, see $(FORMAL_OUT)/$$name.log)"; fi' \
	  | tee $(FORMAL_OUT)/summary.txt
	@passed=$$(grep -c '^PASS' $(FORMAL_OUT)/summary.txt); \
	  total=$(words $(FORMAL_SBY)); \
	  echo "$$passed of $$total proofs passed"; \
	  [ $$passed -eq $$total ]
