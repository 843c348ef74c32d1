rtl/sig/events/macl_sig_record_store.sv
rtl/sig/events/macl_sig_events.sv
