// ============================================================================
// macl_sig_lookup_bind.sv
// Lookup path checkers bound into the hash, index and verify units
// ============================================================================

bind macl_sig_hash macl_sig_hash_sva #(
    .BeatBytes(BeatBytes)
) u_hash_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .seed_i     (seed_i),
    .key_valid_i(key_valid_i),
    .window_i   (window_i),
    .key_valid_o(key_valid_o),
    .hash_o     (hash_o)
);

bind macl_sig_index macl_sig_index_sva #(
    .BeatBytes     (BeatBytes),
    .Class0Capacity(Class0Capacity),
    .Class1Capacity(Class1Capacity),
    .Class2Capacity(Class2Capacity)
) u_index_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .count_i       (count_i),
    .key_valid_i   (key_valid_i),
    .hash_i        (hash_i),
    .lookup_valid_o(lookup_valid_o),
    .index_o       (index_o),
    .table_req_i   (table_req_i),
    .table_done_o  (table_done_o),
    .pilot_rdata_o (pilot_rdata_o)
);

bind macl_sig_verify macl_sig_verify_sva #(
    .BeatBytes     (BeatBytes),
    .Class0Capacity(Class0Capacity),
    .Class1Capacity(Class1Capacity),
    .Class2Capacity(Class2Capacity)
) u_verify_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_valid_i(lookup_valid_i),
    .index_i       (index_i),
    .window_i      (window_i),
    .avail_i       (avail_i),
    .hit_o         (hit_o),
    .id_o          (id_o),
    .table_req_i   (table_req_i),
    .table_done_o  (table_done_o),
    .entry_rdata_o (entry_rdata_o)
);
