rtl/sig/csr/macl_sig_csr.sv
