rtl/sig/index/macl_sig_index.sv
