// ============================================================================
// tb_sig_flow.sv
// Flow checker on front end, delay line and events
// ============================================================================

module tb_sig_flow
  import macl_sig_pkg::*;
#(
    parameter int unsigned BeatBytes   = 2,
    parameter int unsigned RecordDepth = macl_sig_pkg::RECORD_DEPTH
);

  localparam int unsigned MidStages = HASH_STAGES + INDEX_STAGES + VERIFY_STAGES;
  localparam int unsigned Cycles = 200_000;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] hits_t;
  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] ids_t;

  typedef struct packed {
    logic          valid;
    macl_sig_ctx_t ctx;
    hits_t         key_valid;
  } mid_t;

  // --------------------------------------------------------------------------
  // Clock and units
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  logic                                                      pay_valid;
  logic                                                      pay_ready;
  logic            [           BeatBytes-1:0][          7:0] pay_data;
  logic            [           BeatBytes-1:0]                pay_keep;
  logic                                                      pay_last;
  logic            [               TAG_W-1:0]                pay_tag;
  logic                                                      enable;
  logic            [                     1:0]                credit_ret;
  logic                                                      frontend_idle;
  logic                                                      beat_valid_i1;
  macl_sig_ctx_t                                             ctx_i1;
  logic            [HIST_BYTES+BeatBytes-1:0][          7:0] window_i1;
  logic            [           BeatBytes-1:0][SIG_LEN_W-1:0] avail_i1;
  hits_t                                                     key_valid_i1;
  mid_t            [           MidStages-1:0]                mid_q;
  hits_t                                                     hit_free;
  ids_t                                                      id_free;
  hits_t                                                     hit_c2;
  logic                                                      evt_valid;
  logic                                                      evt_ready;
  macl_sig_event_t                                           evt;
  logic                                                      events_idle;
  macl_sig_stat_t                                            stat;

  macl_sig_frontend #(
      .BeatBytes  (BeatBytes),
      .RecordDepth(RecordDepth)
  ) u_frontend (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pay_valid_i (pay_valid),
      .pay_ready_o (pay_ready),
      .pay_data_i  (pay_data),
      .pay_keep_i  (pay_keep),
      .pay_last_i  (pay_last),
      .pay_tag_i   (pay_tag),
      .enable_i    (enable),
      .credit_ret_i(credit_ret),
      .idle_o      (frontend_idle),
      .beat_valid_o(beat_valid_i1),
      .ctx_o       (ctx_i1),
      .window_o    (window_i1),
      .avail_o     (avail_i1),
      .key_valid_o (key_valid_i1)
  );

  // Hash, index and verify stand-in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= '0;
    end else begin
      mid_q[0] <= '{valid: beat_valid_i1, ctx: ctx_i1, key_valid: key_valid_i1};
      for (int unsigned i = 1; i < MidStages; i++) begin
        mid_q[i] <= mid_q[i-1];
      end
    end
  end

  assign hit_c2 = mid_q[MidStages-1].valid ? (hit_free & mid_q[MidStages-1].key_valid) : '0;

  macl_sig_events #(
      .BeatBytes  (BeatBytes),
      .RecordDepth(RecordDepth)
  ) u_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(mid_q[MidStages-1].valid),
      .ctx_i       (mid_q[MidStages-1].ctx),
      .hit_i       (hit_c2),
      .id_i        (id_free),
      .credit_ret_o(credit_ret),
      .evt_valid_o (evt_valid),
      .evt_ready_i (evt_ready),
      .evt_o       (evt),
      .idle_o      (events_idle),
      .stat_o      (stat)
  );

  macl_sig_flow_sva #(
      .BeatBytes  (BeatBytes),
      .RecordDepth(RecordDepth)
  ) u_flow_sva (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pay_valid_i  (pay_valid),
      .pay_ready_i  (pay_ready),
      .pay_keep_i   (pay_keep),
      .pay_last_i   (pay_last),
      .pay_tag_i    (pay_tag),
      .enable_i     (enable),
      .idle_i       (frontend_idle && events_idle),
      .hit_i        (hit_c2),
      .id_i         (id_free),
      .credit_ret_i (credit_ret),
      .evt_valid_i  (evt_valid),
      .evt_ready_i  (evt_ready),
      .evt_i        (evt),
      .credits_i    (u_frontend.credits_q),
      .store_push_i (u_events.store_push),
      .store_full_i (u_events.store_full),
      .store_pop_i  (u_events.store_pop),
      .store_empty_i(u_events.store_empty),
      .store_level_i(u_events.store_level),
      .head_valid_i (u_events.head_valid_q)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Phases change the hit density, the event backpressure and the intake
  // gaps every few hundred cycles.
  int unsigned hit_pct;
  int unsigned ready_pct;
  int unsigned valid_pct;
  int unsigned last_pct;
  int unsigned error_pct;
  int unsigned events_seen;
  int unsigned full_cycles;
  int unsigned starved_cycles;
  int unsigned resets;

  task automatic new_phase();
    hit_pct   = $urandom_range(0, 4) * 15;
    ready_pct = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(10, 100);
    valid_pct = $urandom_range(30, 100);
    last_pct  = $urandom_range(2, 40);
    error_pct = $urandom_range(0, 1) * 3;
  endtask

  // A beat keeps its payload until it is taken
  logic taken_q;

  always @(posedge clk_i) begin
    taken_q <= pay_valid && pay_ready;
  end

  task automatic drive_beat();
    if (pay_valid && !taken_q) return;
    pay_valid = ($urandom_range(1, 100) <= valid_pct);
    pay_last  = ($urandom_range(1, 100) <= last_pct);
    pay_tag   = TAG_W'($urandom);
    for (int unsigned j = 0; j < BeatBytes; j++) pay_data[j] = 8'($urandom);
    pay_keep = '1;
    if (pay_last) pay_keep = BeatBytes'((1 << $urandom_range(0, BeatBytes)) - 1);
    if ($urandom_range(1, 100) <= error_pct) pay_keep = BeatBytes'($urandom);
  endtask

  always @(negedge clk_i) begin
    drive_beat();
    evt_ready = ($urandom_range(1, 100) <= ready_pct);
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        hit_free[j][c] = ($urandom_range(1, 100) <= hit_pct);
        id_free[j][c]  = ID_W'($urandom);
      end
    end
    if ($urandom_range(1, 500) == 1) enable = !enable;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      events_seen    <= events_seen + 32'(evt_valid && evt_ready);
      full_cycles    <= full_cycles + 32'(u_frontend.credits_q == '0);
      starved_cycles <= starved_cycles + 32'(pay_valid && !pay_ready && enable);
    end
  end

  initial begin
    pay_valid      = 1'b0;
    pay_last       = 1'b0;
    pay_keep       = '0;
    pay_tag        = '0;
    pay_data       = '0;
    evt_ready      = 1'b0;
    hit_free       = '0;
    id_free        = '0;
    enable         = 1'b1;
    events_seen    = 0;
    full_cycles    = 0;
    starved_cycles = 0;
    resets         = 0;
    new_phase();
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk_i);
      if (cycle % 400 == 0) new_phase();

      // reset in mid-traffic, twice per run
      if (cycle % (Cycles / 2) == Cycles / 4) begin
        #1 rst_ni = 1'b0;
        resets++;
        @(posedge clk_i);
        #1 rst_ni = 1'b1;
      end
    end

    // every property must have been exercised
    $display("events %0d, cycles with every credit held %0d, refused beats %0d, resets %0d",
             events_seen, full_cycles, starved_cycles, resets);
    if (events_seen == 0 || full_cycles == 0 || starved_cycles == 0 || resets == 0) begin
      $display("TEST FAILED: traffic did not reach every case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
