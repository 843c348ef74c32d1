// ============================================================================
// macl_sig_flow_bind.sv
// Flow checker bound into the signature matcher top
// ============================================================================

bind macl_sig_top macl_sig_flow_sva #(
    .BeatBytes  (BeatBytes),
    .RecordDepth(RecordDepth)
) u_flow_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .pay_valid_i  (pay_valid_i),
    .pay_ready_i  (pay_ready_o),
    .pay_keep_i   (pay_keep_i),
    .pay_last_i   (pay_last_i),
    .pay_tag_i    (pay_tag_i),
    .enable_i     (enable),
    .idle_i       (frontend_idle && events_idle),
    .hit_i        (hit_c2),
    .id_i         (id_c2),
    .credit_ret_i (credit_ret),
    .evt_valid_i  (evt_valid_o),
    .evt_ready_i  (evt_ready_i),
    .evt_i        (evt_o),
    .credits_i    (u_frontend.credits_q),
    .store_push_i (u_events.store_push),
    .store_full_i (u_events.store_full),
    .store_pop_i  (u_events.store_pop),
    .store_empty_i(u_events.store_empty),
    .store_level_i(u_events.store_level),
    .head_valid_i (u_events.head_valid_q)
);
