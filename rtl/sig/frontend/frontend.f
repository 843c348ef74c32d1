rtl/sig/frontend/macl_sig_frontend.sv
