# ============================================================================
# hash_parts.sby
# CRC trees of every key length and the S-box against the reference
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D MACL_NO_ASSERT -I rtl/include rtl/sig/pkg/macl_sig_pkg.sv -f rtl/sig/hash/hash.f macl_sig_lookup_ref_pkg.sv macl_sig_crc_ref.sv macl_sig_hash_parts_fv.sv --top macl_sig_hash_parts_fv
prep -top macl_sig_hash_parts_fv
flatten

[files]
rtl rtl
dv/sig/formal/lookup/macl_sig_lookup_ref_pkg.sv
dv/sig/formal/lookup/macl_sig_crc_ref.sv
dv/sig/formal/lookup/macl_sig_hash_parts_fv.sv
