rtl/sig/hash/macl_sig_gf_pkg.sv
rtl/sig/hash/macl_sig_crc.sv
rtl/sig/hash/macl_sig_gf_inverse.sv
rtl/sig/hash/macl_sig_sbox.sv
rtl/sig/hash/macl_sig_hash.sv
