rtl/sig/verify/macl_sig_verify.sv
