// ============================================================================
// macl_sig_csr_table.sv
// Signature table staging, command and readback registers
// ============================================================================

`include "macl_assert.svh"

module macl_sig_csr_table
  import macl_sig_pkg::*;
  import macl_sig_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register writes
    input logic                  stage_bytes_write_i,
    input logic                  stage_meta_write_i,
    input logic                  stage_pilot_write_i,
    input logic [WORD_SEL_W-1:0] word_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic [AXI_STRB_W-1:0] wstrb_i,

    // Command
    input  logic                 start_i,
    input  logic                 read_i,
    input  logic                 entry_i,
    input  logic [  CLASS_W-1:0] class_i,
    input  logic [  INDEX_W-1:0] index_i,
    output logic                 wait_o,
    output logic                 done_o,
    output logic [SIG_LEN_W-1:0] stage_length_o,

    // Register reads
    output logic [AXI_DATA_W-1:0] stage_word_o,
    output logic [AXI_DATA_W-1:0] stage_meta_o,
    output logic [AXI_DATA_W-1:0] stage_pilot_o,
    output logic [AXI_DATA_W-1:0] rb_word_o,
    output logic [      ID_W-1:0] rb_id_o,
    output logic [ SIG_LEN_W-1:0] rb_length_o,
    output logic [   PILOT_W-1:0] rb_pilot_o,

    // Table port
    output macl_sig_table_req_t               table_req_o,
    input  logic                              pilot_done_i,
    input  logic                [PILOT_W-1:0] pilot_rdata_i,
    input  logic                              entry_done_i,
    input  macl_sig_entry_t                   entry_rdata_i
);

  // --------------------------------------------------------------------------
  // Staging
  // --------------------------------------------------------------------------
  logic [STAGE_WORDS-1:0][AXI_DATA_W-1:0] stage_bytes_q;
  logic [ AXI_DATA_W-1:0]                 stage_meta_q;
  logic [ AXI_DATA_W-1:0]                 stage_pilot_q;
  logic [       ID_W-1:0]                 stage_id;
  logic [  SIG_LEN_W-1:0]                 stage_length;
  logic [ AXI_DATA_W-1:0]                 stage_word;
  logic [ AXI_DATA_W-1:0]                 bytes_merged;

  assign stage_id     = stage_meta_q[META_ID_LSB+:ID_W];
  assign stage_length = stage_meta_q[META_LENGTH_LSB+:SIG_LEN_W];
  assign stage_word   = stage_bytes_q[word_i];
  assign bytes_merged = byte_merge(stage_word, wdata_i, wstrb_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_bytes_q <= '0;
      stage_meta_q  <= '0;
      stage_pilot_q <= '0;
    end else begin
      if (stage_bytes_write_i) begin
        stage_bytes_q[word_i] <= bytes_merged;
      end
      if (stage_meta_write_i) begin
        stage_meta_q <= byte_merge(stage_meta_q, wdata_i, wstrb_i) & META_MASK;
      end
      if (stage_pilot_write_i) begin
        stage_pilot_q <= byte_merge(stage_pilot_q, wdata_i, wstrb_i) & PILOT_MASK;
      end
    end
  end

  assign stage_word_o   = stage_word;
  assign stage_meta_o   = stage_meta_q;
  assign stage_pilot_o  = stage_pilot_q;
  assign stage_length_o = stage_length;

  // --------------------------------------------------------------------------
  // Command
  // --------------------------------------------------------------------------
  logic                          table_valid_q;
  logic                          table_wait_q;
  logic                          table_write_q;
  macl_sig_table_e               table_sel_q;
  logic            [CLASS_W-1:0] table_class_q;
  logic            [INDEX_W-1:0] table_index_q;
  logic                          table_done;

  assign table_done = table_wait_q
      && (table_sel_q == SIG_TABLE_ENTRY ? entry_done_i : pilot_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= 1'b0;
      table_wait_q  <= 1'b0;
      table_write_q <= 1'b0;
      table_sel_q   <= SIG_TABLE_PILOT;
      table_class_q <= '0;
      table_index_q <= '0;
    end else begin
      table_valid_q <= start_i;
      table_wait_q  <= (table_wait_q && !table_done) || start_i;
      if (start_i) begin
        table_write_q <= !read_i;
        table_sel_q   <= macl_sig_table_e'(entry_i);
        table_class_q <= class_i;
        table_index_q <= index_i;
      end
    end
  end

  assign wait_o = table_wait_q;
  assign done_o = table_done;

  // The staged words cannot change while a command waits, as no other
  // request is served until its B response.
  always_comb begin
    table_req_o              = '0;
    table_req_o.valid        = table_valid_q;
    table_req_o.write        = table_write_q;
    table_req_o.table_sel    = table_sel_q;
    table_req_o.cls          = table_class_q;
    table_req_o.index        = table_index_q;
    table_req_o.pilot        = stage_pilot_q[PILOT_W-1:0];
    table_req_o.entry.bytes  = stage_bytes_q;
    table_req_o.entry.length = stage_length;
    table_req_o.entry.id     = stage_id;
  end

  // --------------------------------------------------------------------------
  // Readback
  // --------------------------------------------------------------------------
  logic [STAGE_WORDS-1:0][AXI_DATA_W-1:0] rb_bytes_q;
  logic [       ID_W-1:0]                 rb_id_q;
  logic [  SIG_LEN_W-1:0]                 rb_length_q;
  logic [    PILOT_W-1:0]                 rb_pilot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_bytes_q  <= '0;
      rb_id_q     <= '0;
      rb_length_q <= '0;
      rb_pilot_q  <= '0;
    end else if (table_done && !table_write_q) begin
      if (table_sel_q == SIG_TABLE_ENTRY) begin
        rb_bytes_q  <= entry_rdata_i.bytes;
        rb_id_q     <= entry_rdata_i.id;
        rb_length_q <= entry_rdata_i.length;
      end else begin
        rb_pilot_q <= pilot_rdata_i;
      end
    end
  end

  assign rb_word_o   = rb_bytes_q[word_i];
  assign rb_id_o     = rb_id_q;
  assign rb_length_o = rb_length_q;
  assign rb_pilot_o  = rb_pilot_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(TableValidKnown_A, table_req_o.valid)

  `MACL_ASSERT(TablePulse_A, table_req_o.valid |=> !table_req_o.valid)
  `MACL_ASSERT(StartWhenIdle_A, start_i |-> !table_wait_q)
  `MACL_ASSERT(StagingHeldWhileWaiting_A,
               table_wait_q |-> !(stage_bytes_write_i || stage_meta_write_i || stage_pilot_write_i))

`ifdef MACL_ASSERTIONS_ON
  // Table requests counted from the port alone
  logic table_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_open_q <= 1'b0;
    end else begin
      table_open_q <= (table_open_q || table_req_o.valid) && !(pilot_done_i || entry_done_i);
    end
  end

  `MACL_ASSERT(OneTableRequest_A, table_req_o.valid |-> !table_open_q)
  `MACL_ASSERT(DoneOnRequest_A,
               (pilot_done_i || entry_done_i) |-> table_open_q || table_req_o.valid)
  `MACL_ASSERT(OneDone_A, !(pilot_done_i && entry_done_i))
`endif

endmodule
