rtl/reduce/macl_prio_enc.sv
rtl/reduce/macl_match_reduce.sv
