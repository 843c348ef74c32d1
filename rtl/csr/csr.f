rtl/csr/macl_csr.sv
