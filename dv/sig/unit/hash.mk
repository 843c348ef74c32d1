# ============================================================================
# hash.mk
# Unit bench of the signature hash against the C reference
# ============================================================================

HASH_TB   := $(SIG_UNIT_COMMON) dv/sig/unit/hash/tb_sig_hash_harness.sv \
             dv/sig/unit/hash/tb_sig_sbox_check.sv dv/sig/unit/hash/tb_sig_hash.sv
HASH_REF  := dv/sig/unit/hash/macl_sig_hash_ref.c

# Shipped and formal beat widths in one bench
BENCHES    += hash
hash_TOP   := tb_sig_hash
hash_SRCS  := +incdir+rtl/include rtl/sig/pkg/macl_sig_pkg.sv $(SIG_LOOKUP_BIND_SRCS) -f rtl/sig/hash/hash.f \
              $(HASH_TB) $(HASH_REF)
hash_FLAGS :=
hash_DEPS  := $(HASH_TB) $(HASH_REF) rtl/sig/pkg/macl_sig_pkg.sv rtl/sig/hash/hash.f \
              $(shell cat rtl/sig/hash/hash.f 2> /dev/null)

TESTS += hash:vectors:1 hash:vectors:2
TESTS += hash:sbox:3
TESTS += hash:random:11 hash:random:12 hash:random:13
TESTS += hash:reset:21 hash:reset:22
