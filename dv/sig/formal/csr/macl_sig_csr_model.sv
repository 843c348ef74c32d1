// ============================================================================
// macl_sig_csr_model.sv
// Reference register model of the register block checker
// ============================================================================

`include "macl_assert.svh"

module macl_sig_csr_model
  import macl_sig_pkg::*;
  import macl_sig_csr_ref_pkg::*;
#(
    parameter int unsigned Class0Capacity = CLASS0_CAPACITY,
    parameter int unsigned Class1Capacity = CLASS1_CAPACITY,
    parameter int unsigned Class2Capacity = CLASS2_CAPACITY,
    // Cycles a waiting request may go without progress
    parameter int unsigned ResponseBound  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [AXI_ADDR_W-1:0] awaddr_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic [           3:0] wstrb_i,
    input logic                  bvalid_i,
    input logic                  bready_i,
    input logic [           1:0] bresp_i,
    input logic                  arvalid_i,
    input logic                  arready_i,
    input logic [AXI_ADDR_W-1:0] araddr_i,
    input logic                  rvalid_i,
    input logic                  rready_i,
    input logic [AXI_DATA_W-1:0] rdata_i,
    input logic [           1:0] rresp_i,

    // Matcher control
    input logic stopped_i,

    // Table port
    input macl_sig_table_req_t               table_req_i,
    input logic                              pilot_done_i,
    input logic                [PILOT_W-1:0] pilot_rdata_i,
    input logic                              entry_done_i,
    input macl_sig_entry_t                   entry_rdata_i,

    // Events handed over
    input macl_sig_stat_t stat_i,

    output model_t model_o
);

  localparam capacity_t Capacity = {
    AXI_DATA_W'(Class2Capacity), AXI_DATA_W'(Class1Capacity), AXI_DATA_W'(Class0Capacity)
  };

  `MACL_ASSERT_STATIC(g_stall_width, ResponseBound < 2 ** STALL_W)

  // ==========================================================================
  // Requests
  // ==========================================================================
  logic up_q;
  logic up2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q  <= 1'b0;
      up2_q <= 1'b0;
    end else begin
      up_q  <= 1'b1;
      up2_q <= up_q;
    end
  end

  // Channel handshakes
  logic aw_taken;
  logic w_taken;
  logic b_taken;
  logic ar_taken;
  logic r_taken;

  assign aw_taken = awvalid_i && awready_i;
  assign w_taken  = wvalid_i && wready_i;
  assign b_taken  = bvalid_i && bready_i;
  assign ar_taken = arvalid_i && arready_i;
  assign r_taken  = rvalid_i && rready_i;

  // Open requests, one of each kind at most
  logic                  aw_open_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic                  w_open_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic                  ar_open_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic                  pair_open;
  logic                  b_held_q;
  logic                  r_held_q;
  logic                  b_new;
  logic                  r_new;
  logic                  b_served_q;
  logic                  r_served_q;

  assign pair_open = aw_open_q && w_open_q;
  assign b_new     = bvalid_i && !b_held_q;
  assign r_new     = rvalid_i && !r_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q  <= 1'b0;
      w_open_q   <= 1'b0;
      ar_open_q  <= 1'b0;
      b_held_q   <= 1'b0;
      r_held_q   <= 1'b0;
      b_served_q <= 1'b0;
      r_served_q <= 1'b0;
    end else begin
      if (b_taken) begin
        aw_open_q  <= 1'b0;
        w_open_q   <= 1'b0;
        b_served_q <= 1'b0;
      end else if (b_new) begin
        b_served_q <= 1'b1;
      end
      if (aw_taken) aw_open_q <= 1'b1;
      if (w_taken) w_open_q <= 1'b1;
      if (r_taken) begin
        ar_open_q  <= 1'b0;
        r_served_q <= 1'b0;
      end else if (r_new) begin
        r_served_q <= 1'b1;
      end
      if (ar_taken) ar_open_q <= 1'b1;
      b_held_q <= bvalid_i && !bready_i;
      r_held_q <= rvalid_i && !rready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_taken) aw_addr_q <= awaddr_i;
    if (w_taken) begin
      w_data_q <= wdata_i;
      w_strb_q <= wstrb_i;
    end
    if (ar_taken) ar_addr_q <= araddr_i;
  end

  // Table requests in flight
  macl_sig_table_req_t [TABLE_LATENCY-1:0] req_pipe_q;
  logic                [TABLE_LATENCY-1:0] pilot_pipe_q;
  logic                [TABLE_LATENCY-1:0] entry_pipe_q;
  macl_sig_table_req_t                     done_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_pipe_q <= '0;
      entry_pipe_q <= '0;
    end else begin
      pilot_pipe_q <= {
        pilot_pipe_q[TABLE_LATENCY-2:0],
        table_req_i.valid && table_req_i.table_sel == SIG_TABLE_PILOT
      };
      entry_pipe_q <= {
        entry_pipe_q[TABLE_LATENCY-2:0],
        table_req_i.valid && table_req_i.table_sel == SIG_TABLE_ENTRY
      };
    end
  end

  always_ff @(posedge clk_i) begin
    req_pipe_q <= {req_pipe_q[TABLE_LATENCY-2:0], table_req_i};
  end

  assign done_req = req_pipe_q[TABLE_LATENCY-1];

  // ==========================================================================
  // Stopped state over each open access
  // ==========================================================================
  // The proof keeps STATUS.STOPPED from rising while an access is open, but
  // the matcher can stop at any time. An access that meets the rise may be
  // decided either way, so its response picks the reading.
  logic stopped_q;
  logic stopped_rise;
  logic w_window;
  logic r_window;
  logic w_rose_q;
  logic r_rose_q;
  logic w_race;
  logic r_race;

  assign stopped_rise = stopped_i && !stopped_q;
  assign w_window     = (aw_open_q || w_open_q) && !b_served_q;
  assign r_window     = ar_open_q && !r_served_q;
  assign w_race       = w_rose_q || (w_window && stopped_rise);
  assign r_race       = r_rose_q || (r_window && stopped_rise);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b1;
      w_rose_q  <= 1'b0;
      r_rose_q  <= 1'b0;
    end else begin
      stopped_q <= stopped_i;
      w_rose_q  <= w_race && !b_taken;
      r_rose_q  <= r_race && !r_taken;
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // A write takes effect in the cycle of its B response at the latest, and
  // the model commits it at the end of that cycle. Until then the block may
  // show the old or the new value. A read is answered with the state between
  // its address handshake, or the last write served after it, and its R
  // response.
  regs_t                  regs_q;
  regs_t                  regs_new;
  err_t                   err_q;
  err_t                   unsure_q;
  logic  [AXI_DATA_W-1:0] packets_q;
  logic  [AXI_DATA_W-1:0] matches_q;
  logic  [AXI_DATA_W-1:0] framing_q;
  err_t                   stat_err;
  err_t                   stat_err_q;
  err_t                   window_stat_q;

  // Decision on the open write and the open read
  err_t                   w_refusal_now;
  err_t                   w_refusal_stopped;
  err_t                   w_refusal_running;
  err_t                   w_refusal;
  err_t                   w_refusal_any;
  err_t                   w_race_unsure;
  err_t                   r_refusal;
  err_t                   r_refusal_any;
  logic                   w_okay;
  logic                   r_okay;
  err_t                   w_clear;
  logic                   is_tbl_cmd;
  logic                   is_table_read;

  assign stat_err = {5'b0, stat_i.oversize, stat_i.framing_err};

  assign w_refusal_now = write_refusal(regs_q, Capacity, aw_addr_q, w_data_q, w_strb_q, stopped_i);
  assign w_refusal_stopped = write_refusal(regs_q, Capacity, aw_addr_q, w_data_q, w_strb_q, 1'b1);
  assign w_refusal_running = write_refusal(regs_q, Capacity, aw_addr_q, w_data_q, w_strb_q, 1'b0);

  // A write refused in a race for BUSY or for a later check leaves either bit
  always_comb begin
    w_refusal     = w_refusal_now;
    w_okay        = w_refusal_now == '0;
    w_race_unsure = '0;
    if (w_race && b_new) begin
      if (bresp_i == RESP_OKAY) begin
        w_refusal = w_refusal_stopped;
        w_okay    = w_refusal_stopped == '0;
      end else if (w_refusal_stopped == '0 || w_refusal_stopped == w_refusal_running) begin
        w_refusal = w_refusal_running;
        w_okay    = w_refusal_running == '0;
      end else begin
        w_refusal     = '0;
        w_okay        = 1'b0;
        w_race_unsure = w_refusal_stopped | w_refusal_running;
      end
    end
  end

  assign w_refusal_any = w_refusal | (w_race ? w_refusal_stopped | w_refusal_running : '0);

  always_comb begin
    r_refusal = read_refusal(ar_addr_q, stopped_i);
    if (r_race && r_new) r_refusal = read_refusal(ar_addr_q, rresp_i == RESP_OKAY);
  end

  assign r_refusal_any = r_refusal | (r_race ? read_refusal(ar_addr_q, 1'b0) : '0);
  assign r_okay = (r_refusal == '0);
  assign w_clear = (w_okay && aw_addr_q == ADDR_ERR_STATUS && w_strb_q[0]) ?
      w_data_q[ERR_BITS-1:0] : '0;
  assign regs_new = w_okay ? write_effect(regs_q, aw_addr_q, w_data_q, w_strb_q) : regs_q;
  assign is_tbl_cmd = w_okay && aw_addr_q == ADDR_TBL_CMD;
  assign is_table_read = w_data_q[CMD_READ_BIT];

  // Stat bits seen while the open write could take effect
  logic pair_closing;

  assign pair_closing = (aw_taken || (aw_open_q && !b_taken)) && (w_taken || (w_open_q && !b_taken))
      && !(pair_open && !b_taken);

  always_ff @(posedge clk_i) begin
    stat_err_q <= stat_err;
    if (pair_closing) begin
      window_stat_q <= stat_err;
    end else begin
      window_stat_q <= window_stat_q | stat_err;
    end
  end

  // ERR_STATUS after the served access, before this cycle's events. A bit
  // that a W1C write clears while events set it is uncertain until read.
  err_t err_served;
  err_t unsure_served;

  always_comb begin
    err_served    = err_q;
    unsure_served = unsure_q;
    if (b_new && pair_open) begin
      err_served    = (err_q & ~w_clear) | (w_clear & stat_err_q) | w_refusal;
      unsure_served = (unsure_q & ~w_clear) | (w_clear & window_stat_q & ~stat_err_q);
      unsure_served = unsure_served | (w_race_unsure & ~err_served);
    end
    if (r_new && ar_open_q) begin
      err_served = err_served | r_refusal;
      if (r_okay && ar_addr_q == ADDR_ERR_STATUS) begin
        err_served    = (err_served & ~unsure_q) | (rdata_i[ERR_BITS-1:0] & unsure_q);
        unsure_served = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q    <= '0;
      err_q     <= '0;
      unsure_q  <= '0;
      packets_q <= '0;
      matches_q <= '0;
      framing_q <= '0;
    end else begin
      if (b_new && pair_open) regs_q <= regs_new;

      // readback from the unit's answer
      if (pilot_done_i && !done_req.write) regs_q.rb_pilot <= pilot_rdata_i;
      if (entry_done_i && !done_req.write) begin
        regs_q.rb_bytes  <= entry_rdata_i.bytes;
        regs_q.rb_id     <= entry_rdata_i.id;
        regs_q.rb_length <= entry_rdata_i.length;
      end

      err_q     <= err_served | stat_err;
      unsure_q  <= unsure_served & ~stat_err;
      packets_q <= packets_q + AXI_DATA_W'(stat_i.packet);
      matches_q <= matches_q + AXI_DATA_W'(stat_i.match);
      framing_q <= framing_q + AXI_DATA_W'(stat_i.framing_err);
    end
  end

  // --------------------------------------------------------------------------
  // Read window
  // --------------------------------------------------------------------------
  // Values at the start of the window of the open read. The master can hold
  // a response for as long as it likes, so a counter can go a full turn of
  // 2^32 within one window. After that any value read is one it held.
  logic [AXI_DATA_W-1:0] packets_lo_q;
  logic [AXI_DATA_W-1:0] matches_lo_q;
  logic [AXI_DATA_W-1:0] framing_lo_q;
  logic                  packets_turned_q;
  logic                  matches_turned_q;
  logic                  framing_turned_q;
  err_t                  err_lo_q;
  logic                  seen_stopped_q;
  logic                  seen_running_q;
  logic                  window_start;

  assign window_start = ar_taken || (ar_open_q && !r_served_q && b_new);

  always_ff @(posedge clk_i) begin
    if (window_start) begin
      packets_lo_q     <= packets_q;
      matches_lo_q     <= matches_q;
      framing_lo_q     <= framing_q;
      packets_turned_q <= 1'b0;
      matches_turned_q <= 1'b0;
      framing_turned_q <= 1'b0;
      err_lo_q         <= err_served & ~unsure_served;
      seen_stopped_q   <= stopped_i;
      seen_running_q   <= !stopped_i;
    end else begin
      packets_turned_q <= packets_turned_q || (stat_i.packet && packets_q + 1'b1 == packets_lo_q);
      matches_turned_q <= matches_turned_q || (stat_i.match && matches_q + 1'b1 == matches_lo_q);
      framing_turned_q <= framing_turned_q
          || (stat_i.framing_err && framing_q + 1'b1 == framing_lo_q);
      seen_stopped_q <= seen_stopped_q || stopped_i;
      seen_running_q <= seen_running_q || !stopped_i;
    end
  end

  // --------------------------------------------------------------------------
  // Order of service
  // --------------------------------------------------------------------------
  // A write waiting when a read is offered goes first. A read offered while
  // one write channel alone has been taken goes first.
  logic read_offered;
  logic write_waiting;
  logic write_first_q;
  logic read_first_q;

  assign read_offered  = arvalid_i && !ar_open_q;
  assign write_waiting = (pair_open && !b_served_q && !b_new) || pair_closing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_first_q <= 1'b0;
      read_first_q  <= 1'b0;
    end else begin
      if (read_offered && write_waiting) begin
        write_first_q <= 1'b1;
      end else if (b_new) begin
        write_first_q <= 1'b0;
      end
      if (read_offered && aw_open_q != w_open_q && !pair_closing) begin
        read_first_q <= 1'b1;
      end else if (r_new) begin
        read_first_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table command of the open write
  // --------------------------------------------------------------------------
  logic requested_q;
  logic answered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= 1'b0;
      answered_q  <= 1'b0;
    end else if (b_taken || !pair_open) begin
      requested_q <= 1'b0;
      answered_q  <= 1'b0;
    end else begin
      if (table_req_i.valid) requested_q <= 1'b1;
      if (pilot_done_i || entry_done_i) answered_q <= 1'b1;
    end
  end


  // --------------------------------------------------------------------------
  // Progress and held responses
  // --------------------------------------------------------------------------
  logic [$clog2(ResponseBound+1)-1:0] stall_q;
  logic                               work;
  logic                               progress;

  assign work = (pair_open && !b_served_q) || (ar_open_q && !r_served_q)
      || (awvalid_i && !aw_open_q && (wvalid_i || w_open_q))
      || (wvalid_i && !w_open_q && (awvalid_i || aw_open_q))
      || (arvalid_i && !ar_open_q);
  assign progress = aw_taken || w_taken || ar_taken || b_new || r_new
      || (bvalid_i && !bready_i) || (rvalid_i && !rready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (progress || !work) begin
      stall_q <= '0;
    end else if (stall_q != ResponseBound) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  logic [           1:0] bresp_q;
  logic [           1:0] rresp_q;
  logic [AXI_DATA_W-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    bresp_q <= bresp_i;
    rresp_q <= rresp_i;
    rdata_q <= rdata_i;
  end

  // ==========================================================================
  // State seen by the properties
  // ==========================================================================
  assign model_o.up = up_q;
  assign model_o.up2 = up2_q;
  assign model_o.aw_taken = aw_taken;
  assign model_o.w_taken = w_taken;
  assign model_o.b_taken = b_taken;
  assign model_o.ar_taken = ar_taken;
  assign model_o.r_taken = r_taken;
  assign model_o.aw_open = aw_open_q;
  assign model_o.w_open = w_open_q;
  assign model_o.ar_open = ar_open_q;
  assign model_o.aw_addr = aw_addr_q;
  assign model_o.w_data = w_data_q;
  assign model_o.ar_addr = ar_addr_q;
  assign model_o.pair_open = pair_open;
  assign model_o.b_held = b_held_q;
  assign model_o.r_held = r_held_q;
  assign model_o.b_new = b_new;
  assign model_o.r_new = r_new;
  assign model_o.b_served = b_served_q;
  assign model_o.r_served = r_served_q;
  assign model_o.done_req = done_req;
  assign model_o.pilot_due = pilot_pipe_q[TABLE_LATENCY-1];
  assign model_o.entry_due = entry_pipe_q[TABLE_LATENCY-1];
  assign model_o.stopped_prev = stopped_q;
  assign model_o.regs = regs_q;
  assign model_o.regs_new = regs_new;
  assign model_o.err = err_q;
  assign model_o.unsure = unsure_q;
  assign model_o.packets_now = packets_q;
  assign model_o.matches_now = matches_q;
  assign model_o.framing_now = framing_q;
  assign model_o.w_refusal = w_refusal;
  assign model_o.w_refusal_any = w_refusal_any;
  assign model_o.r_refusal = r_refusal;
  assign model_o.r_refusal_any = r_refusal_any;
  assign model_o.w_okay = w_okay;
  assign model_o.r_okay = r_okay;
  assign model_o.w_clear = w_clear;
  assign model_o.is_tbl_cmd = is_tbl_cmd;
  assign model_o.is_table_read = is_table_read;
  assign model_o.packets_low = packets_lo_q;
  assign model_o.matches_low = matches_lo_q;
  assign model_o.framing_low = framing_lo_q;
  assign model_o.packets_turned = packets_turned_q;
  assign model_o.matches_turned = matches_turned_q;
  assign model_o.framing_turned = framing_turned_q;
  assign model_o.err_read_lo = err_lo_q;
  assign model_o.seen_stopped = seen_stopped_q;
  assign model_o.seen_running = seen_running_q;
  assign model_o.write_first = write_first_q;
  assign model_o.read_first = read_first_q;
  assign model_o.requested = requested_q;
  assign model_o.answered = answered_q;
  assign model_o.stall = STALL_W'(stall_q);
  assign model_o.bresp_prev = bresp_q;
  assign model_o.rresp_prev = rresp_q;
  assign model_o.rdata_prev = rdata_q;

endmodule
