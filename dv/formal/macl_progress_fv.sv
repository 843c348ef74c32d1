// ============================================================================
// macl_progress_fv.sv
// Proof harness for write-back, readback and intake progress
// ============================================================================

module macl_progress_fv
  import macl_pkg::*;
  import macl_update_pkg::*;
  import macl_fv_pkg::*;
#(
    parameter int unsigned RulesPerModule = 2,
    parameter int unsigned V4Strides      = 3,
    parameter int unsigned V6Strides      = 6,
    parameter int unsigned BubbleSpacing  = 4,
    parameter int unsigned QueueDepth     = 4,
    parameter bit          CheckIntake    = 1'b1,
    parameter bit          CheckEngine    = 1'b1
) (
    input logic           clk_i,
    input logic           rst_ni,
    input macl_fv_drive_t drive_i
);

  localparam int unsigned FirstProbe = first_probe(QueueDepth);
  localparam int unsigned V4Probes = probe_count(V4Strides);
  localparam int unsigned V6Probes = probe_count(V6Strides);
  localparam int unsigned SlotWait = slot_wait(BubbleSpacing);
  localparam int unsigned Depth = RESULT_DEPTH;
  localparam int unsigned Stages = LATENCY - 1;
  localparam int unsigned ProbeDepth = STAGE_R2 - STAGE_K3 + 1;
  localparam int unsigned ActDepth = STAGE_A2 - STAGE_K3 + 1;

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SlotW = $clog2(FirstProbe + 2);
  localparam int unsigned ProbeW = $clog2(V6Probes + 2);
  localparam int unsigned CycleW = $clog2(BubbleSpacing + TAIL_CYCLES + 2);
  localparam int unsigned PtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned LevelW = $clog2(QueueDepth + 1);

  // ==========================================================================
  // Block under proof
  // ==========================================================================
  macl_fv_observe_t observe;

  macl_top_fv #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .BubbleSpacing (BubbleSpacing),
      .QueueDepth    (QueueDepth)
  ) u_fv (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .drive_i  (drive_i),
      .observe_o(observe)
  );

  // ==========================================================================
  // Observed events
  // ==========================================================================
  logic                            rst_n;
  logic                            slot;
  logic                            slot_req;
  logic                            head_valid;
  macl_entry_op_e                  head_op;
  logic                            release_head;
  logic                            rb_busy;
  logic                            probe;
  logic                            accept;
  logic                            pop;
  logic           [      PtrW-1:0] queue_head;
  logic           [      PtrW-1:0] queue_tail;
  logic           [    LevelW-1:0] queue_level;
  logic           [QueueDepth-1:0] occupied;

  assign rst_n        = u_fv.u_dut.rst_n;
  assign slot         = !u_fv.u_dut.k2_valid;
  assign slot_req     = u_fv.u_dut.slot_req;
  assign head_valid   = u_fv.u_dut.u_update_engine.head_valid;
  assign head_op      = u_fv.u_dut.u_update_engine.entry_q[u_fv.u_dut.u_update_engine.head_q].op;
  assign release_head = u_fv.u_dut.u_update_engine.wb_release;
  assign rb_busy      = u_fv.u_dut.readback.state == RB_BUSY;
  assign probe        = u_fv.u_dut.u_update_engine.rb_go;
  assign accept       = drive_i.key_valid && observe.key_ready;
  assign pop          = observe.res_valid && drive_i.res_ready;
  assign queue_head   = u_fv.u_dut.u_update_engine.head_q;
  assign queue_tail   = u_fv.u_dut.u_update_engine.tail_q;
  assign queue_level  = u_fv.u_dut.u_update_engine.level_q;
  assign occupied     = u_fv.u_dut.u_update_engine.occupied_q;

  // ==========================================================================
  // Write-back of the queue head
  // ==========================================================================
  logic [SlotW-1:0] head_slots_q;
  logic [SlotW-1:0] head_limit;
  logic [SlotW-1:0] head_word;
  logic             turn;

  assign head_limit = (head_op == ENTRY_WRITE_RULE) ? SlotW'(RULE_SLOTS) : SlotW'(OTHER_SLOTS);
  assign head_word  = SlotW'(u_fv.u_dut.u_update_engine.u_writeback.word_q);
  assign turn       = u_fv.u_dut.u_update_engine.u_readback.turn_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      head_slots_q <= '0;
    end else if (!head_valid || release_head) begin
      head_slots_q <= '0;
    end else if (slot) begin
      head_slots_q <= head_slots_q + 1'b1;
    end
  end

  // ==========================================================================
  // Slot supply
  // ==========================================================================
  logic [CycleW-1:0] starved_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      starved_q <= '0;
    end else if (!slot_req || slot) begin
      starved_q <= '0;
    end else begin
      starved_q <= starved_q + 1'b1;
    end
  end

  // ==========================================================================
  // Readback
  // ==========================================================================
  logic [ SlotW-1:0] rb_wait_q;
  logic [ProbeW-1:0] probes_q;
  logic [ProbeW-1:0] probe_total;
  logic [CycleW-1:0] tail_q;

  assign probe_total = (u_fv.u_dut.readback.mode == MODE_IPV6) ? ProbeW'(V6Probes) : ProbeW'(V4Probes);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rb_wait_q <= '0;
      probes_q  <= '0;
      tail_q    <= '0;
    end else if (!rb_busy) begin
      rb_wait_q <= '0;
      probes_q  <= '0;
      tail_q    <= '0;
    end else begin
      if (probe) begin
        rb_wait_q <= '0;
        probes_q  <= probes_q + 1'b1;
      end else if (slot && rb_wait_q != '1) begin
        rb_wait_q <= rb_wait_q + 1'b1;
      end
      if (probes_q == probe_total && tail_q != '1) tail_q <= tail_q + 1'b1;
    end
  end

  // Entries queued ahead of the readback, and releases since its doorbell
  logic [LevelW-1:0] older_q;
  logic [  LevelW:0] released_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      older_q    <= '0;
      released_q <= '0;
    end else if (u_fv.u_dut.u_update_engine.rb_start) begin
      older_q    <= queue_level - LevelW'(release_head);
      released_q <= '0;
    end else if (rb_busy && release_head) begin
      if (older_q != '0) older_q <= older_q - 1'b1;
      if (released_q != '1) released_q <= released_q + 1'b1;
    end
  end

  // Probe and tap positions inside the readback
  logic [          31:0] issue_pos;
  logic [          31:0] take_pos;
  logic [          31:0] last_stride;
  logic [          31:0] issue_stride;
  logic [          31:0] take_stride;
  logic [  STRIDE_W-1:0] issue_word;
  logic [  STRIDE_W-1:0] take_word;
  logic                  issue_valid;
  logic                  issue_done;
  logic                  take_valid;
  logic                  take_done;
  logic                  act_issued;
  logic                  act_done;
  logic [ProbeDepth-1:0] probe_track;
  logic [  ActDepth-1:0] act_track;

  assign last_stride  = 32'(u_fv.u_dut.u_update_engine.u_readback.last_stride);
  assign issue_stride = 32'(u_fv.u_dut.u_update_engine.u_readback.issue_stride_q);
  assign issue_word   = u_fv.u_dut.u_update_engine.u_readback.issue_word_q;
  assign issue_valid  = u_fv.u_dut.u_update_engine.u_readback.issue_valid_q;
  assign issue_done   = u_fv.u_dut.u_update_engine.u_readback.issue_done_q;
  assign take_stride  = 32'(u_fv.u_dut.u_update_engine.u_readback.take_stride_q);
  assign take_word    = u_fv.u_dut.u_update_engine.u_readback.take_word_q;
  assign take_valid   = u_fv.u_dut.u_update_engine.u_readback.take_valid_q;
  assign take_done    = u_fv.u_dut.u_update_engine.u_readback.take_done_q;
  assign act_issued   = u_fv.u_dut.u_update_engine.u_readback.act_issued_q;
  assign act_done     = u_fv.u_dut.u_update_engine.u_readback.act_done_q;
  assign probe_track  = u_fv.u_dut.u_update_engine.u_readback.probe_track_q;
  assign act_track    = u_fv.u_dut.u_update_engine.u_readback.act_track_q;

  always_comb begin
    if (issue_done) begin
      issue_pos = 32'(probe_total);
    end else if (issue_valid) begin
      issue_pos = 32'(probe_total) - 1;
    end else begin
      issue_pos = issue_stride * STRIDE_VALUES + 32'(issue_word);
    end

    if (take_done) begin
      take_pos = 32'(probe_total);
    end else if (take_valid) begin
      take_pos = 32'(probe_total) - 1;
    end else begin
      take_pos = take_stride * STRIDE_VALUES + 32'(take_word);
    end
  end

  // ==========================================================================
  // Intake
  // ==========================================================================
  logic [Stages-1:0] sent_q;
  logic [CountW-1:0] owed_q;
  logic [CountW-1:0] in_flight;
  logic [CycleW-1:0] since_drop_q;
  logic              intake_due;
  logic              drop;

  assign intake_due = u_fv.u_dut.csr_intake_en && u_fv.u_dut.init_done && owed_q < CountW'(Depth);
  assign drop       = intake_due && !observe.key_ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sent_q       <= '0;
      owed_q       <= '0;
      since_drop_q <= CycleW'(BubbleSpacing);
    end else begin
      sent_q <= {sent_q[Stages-2:0], accept};
      owed_q <= owed_q + CountW'(accept) - CountW'(pop);
      if (drop) begin
        since_drop_q <= CycleW'(1);
      end else if (since_drop_q != CycleW'(BubbleSpacing)) begin
        since_drop_q <= since_drop_q + 1'b1;
      end
    end
  end

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < Stages; i++) begin
      in_flight = in_flight + CountW'(sent_q[i]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Each group also asserts the invariants that make its induction close
  always_comb begin
    if (rst_n && CheckIntake) begin
      // intake open whenever it may be, apart from spaced forced bubbles
      if (observe.key_ready) assert (intake_due);
      if (drop) begin
        assert (since_drop_q == CycleW'(BubbleSpacing));
        assert (slot_req);
      end

      // a slot at least once in every SlotWait + 1 cycles while requested
      assert (starved_q <= CycleW'(SlotWait));

      // credits
      assert (owed_q <= CountW'(Depth));
      assert (u_fv.u_dut.u_frontend.credits_q == CountW'(Depth) - owed_q);
      assert (32'(owed_q) == 32'(u_fv.u_dut.u_resolver.u_result_fifo.level_o) + 32'(in_flight));
    end

    if (rst_n && CheckEngine) begin
      // head written back and released within its slot budget
      if (head_valid) assert (head_slots_q < head_limit);

      // queue shape
      if (!u_fv.u_dut.init_done) assert (occupied == '0);
      assert (32'(queue_level) <= QueueDepth);
      assert (32'(queue_tail) == (32'(queue_head) + 32'(queue_level)) % QueueDepth);
      for (int i = 0; i < QueueDepth; i++) begin
        assert (occupied[(32'(queue_head)+i)%QueueDepth] == (i < 32'(queue_level)));
      end

      // slots spent on the head, at most one of them taken by a probe
      if (head_word != '0) assert (head_valid && head_op == ENTRY_WRITE_RULE);
      if (head_valid && head_op == ENTRY_WRITE_RULE) begin
        assert (head_slots_q == head_word || (head_slots_q == head_word + 1'b1 && !turn));
      end
      if (head_valid && head_op != ENTRY_WRITE_RULE) begin
        assert (head_slots_q == '0 || (head_slots_q == SlotW'(1) && !turn));
      end
    end

    if (rst_n && CheckEngine && rb_busy) begin
      // readback probes keep coming, then the readback ends
      assert (probes_q <= probe_total);
      if (probes_q == '0) begin
        assert (rb_wait_q <= SlotW'(FirstProbe));
      end else if (probes_q < probe_total) begin
        assert (rb_wait_q <= SlotW'(NEXT_PROBE));
      end
      assert (tail_q < CycleW'(TAIL_CYCLES));

      // issue and take counters
      assert (u_fv.u_dut.init_done);
      assert (32'(probes_q) == issue_pos);
      assert (take_pos + 32'($countones(probe_track)) == issue_pos);
      assert (issue_stride <= last_stride);
      assert (take_stride <= last_stride);
      if (issue_valid) assert (issue_word == '0 && issue_stride == last_stride);
      if (take_valid) assert (take_word == '0 && take_stride == last_stride);
      if (issue_done) assert (issue_valid);
      if (take_done) assert (take_valid);
      if (probes_q != probe_total) assert (tail_q == '0);
      for (int j = 0; j < ProbeDepth; j++) begin
        if (j < 32'(tail_q)) assert (!probe_track[j]);
      end

      // action read on the first probe
      assert (act_issued == (probes_q != '0));
      if (!act_issued) assert (!act_done);
      if (!act_issued || act_done) begin
        assert (act_track == '0);
      end else begin
        assert ($countones(act_track) == 1);
      end
      for (int j = 0; j < ActDepth; j++) begin
        if (act_track[j]) assert (32'(probes_q) <= j + 1);
      end

      // entries ahead of the readback
      assert (older_q <= queue_level);
      for (int i = 0; i < QueueDepth; i++) begin
        if (occupied[(32'(queue_head) + i) % QueueDepth] &&
            u_fv.u_dut.u_update_engine.rb_older_q[(32'(queue_head) + i) % QueueDepth]) begin
          assert (i < 32'(older_q));
        end
      end

      // slots spent before the first probe
      if (probes_q == '0) begin
        assert (32'(released_q) + 32'(older_q) <= QueueDepth);
        if (older_q == '0 && released_q != '0) assert (turn && head_word == '0);
        assert (32'(rb_wait_q) <=
                STRIDE_VALUES * 32'(released_q) + (head_valid ? 32'(head_word) : 0));
      end

      // slots spent between probes
      if (probes_q != '0) assert ((occupied & u_fv.u_dut.u_update_engine.rb_older_q) == '0);
      if (probes_q != '0 && probes_q < probe_total && !turn) begin
        if (head_valid) begin
          assert (rb_wait_q <= head_word);
        end else begin
          assert (rb_wait_q == '0);
        end
      end
    end
  end

endmodule
