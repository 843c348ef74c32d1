rtl/common/macl_reset_sync.sv
rtl/common/macl_delay.sv
rtl/common/macl_fifo.sv
rtl/common/macl_ram_1r1w.sv
rtl/common/macl_ram_1rw.sv
