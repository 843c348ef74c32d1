# ============================================================================
# hash_lanes.sby
# Signature hash against the reference, every lane and class
# ============================================================================

[options]
mode prove
depth 2

# Boolector closes the induction step in about 3 minutes. Bitwuzla did not
# finish it for one lane and class in 5 minutes.
[engines]
smtbmc boolector

[script]
read_slang -D MACL_NO_ASSERT -I rtl/include rtl/sig/pkg/macl_sig_pkg.sv -f rtl/sig/hash/hash.f macl_sig_lookup_ref_pkg.sv macl_sig_crc_ref.sv macl_sig_hash_fv.sv --top macl_sig_hash_fv -G BeatBytes=2
prep -top macl_sig_hash_fv
cutpoint w:u_dut.g_h3_lane*.u_sbox_?.data_o w:u_dut.g_h3_lane*.column_?
flatten

[files]
rtl rtl
dv/sig/formal/lookup/macl_sig_lookup_ref_pkg.sv
dv/sig/formal/lookup/macl_sig_crc_ref.sv
dv/sig/formal/lookup/macl_sig_hash_fv.sv
