rtl/update/macl_update_engine.sv
