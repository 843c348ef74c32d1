rtl/sig/csr/macl_sig_csr_pkg.sv
rtl/sig/csr/macl_sig_csr_axi.sv
rtl/sig/csr/macl_sig_csr_table.sv
rtl/sig/csr/macl_sig_csr.sv
