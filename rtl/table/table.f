rtl/table/macl_stride_bank.sv
