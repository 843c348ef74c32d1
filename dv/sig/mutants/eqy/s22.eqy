# s22: doubling with bit 0 set flips bit 0 of every xtime result
# Each MixColumns output byte sums exactly two doublings, so the two flipped
# bits cancel and every column comes out unchanged. The CRCs, the field
# inverses and the S-boxes are boxed, because the mutated function lies
# between them. Their outputs are then free inputs, equal on both sides, and
# their inputs are compared. The proof runs at the 2-byte beat of the formal
# build.
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/sig/pkg/macl_sig_pkg.sv @ROOT@/rtl/sig/hash/macl_sig_gf_pkg.sv @ROOT@/rtl/sig/hash/macl_sig_crc.sv @ROOT@/rtl/sig/hash/macl_sig_gf_inverse.sv @ROOT@/rtl/sig/hash/macl_sig_sbox.sv @GOLD@ --top macl_sig_hash --keep-hierarchy -G BeatBytes=2
blackbox macl_sig_crc* macl_sig_gf_inverse* macl_sig_sbox*
prep -top macl_sig_hash
opt_clean

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/sig/pkg/macl_sig_pkg.sv @ROOT@/rtl/sig/hash/macl_sig_gf_pkg.sv @ROOT@/rtl/sig/hash/macl_sig_crc.sv @ROOT@/rtl/sig/hash/macl_sig_gf_inverse.sv @ROOT@/rtl/sig/hash/macl_sig_sbox.sv @GATE@ --top macl_sig_hash --keep-hierarchy -G BeatBytes=2
blackbox macl_sig_crc* macl_sig_gf_inverse* macl_sig_sbox*
prep -top macl_sig_hash
opt_clean

# One partition
[collect *]
group *

[strategy simple]
use sat
depth 2
