rtl/range/macl_range_bank.sv
