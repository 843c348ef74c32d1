rtl/update/macl_update_pkg.sv
rtl/update/macl_override.sv
rtl/update/macl_writeback.sv
rtl/update/macl_readback.sv
rtl/update/macl_update_engine.sv
