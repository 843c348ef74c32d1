rtl/sig/events/macl_sig_events.sv
