rtl/frontend/macl_key_frontend.sv
