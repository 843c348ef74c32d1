# ============================================================================
# hash_column_lane1.sby
# First S-box layer and MixColumns of the signature hash, lane 1
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc boolector

[script]
read_slang -D MACL_NO_ASSERT -I rtl/include rtl/sig/pkg/macl_sig_pkg.sv -f rtl/sig/hash/hash.f macl_sig_lookup_ref_pkg.sv macl_sig_crc_ref.sv macl_sig_hash_fv.sv --top macl_sig_hash_fv -G BeatBytes=2 -G ColumnOnly=1 -G OnlyLane=1
prep -top macl_sig_hash_fv
flatten

[files]
rtl rtl
dv/sig/formal/lookup/macl_sig_lookup_ref_pkg.sv
dv/sig/formal/lookup/macl_sig_crc_ref.sv
dv/sig/formal/lookup/macl_sig_hash_fv.sv
