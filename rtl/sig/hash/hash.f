rtl/sig/hash/macl_sig_hash.sv
