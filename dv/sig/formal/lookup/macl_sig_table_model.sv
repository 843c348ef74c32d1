// ============================================================================
// macl_sig_table_model.sv
// Pilot or entry table model for the lookup checkers
// ============================================================================

module macl_sig_table_model
  import macl_sig_pkg::*;
#(
    parameter  int unsigned WordW = PILOT_W,
    // Words kept per class. With 1, only the word that track_i names is kept.
    parameter  int unsigned Depth = 1,
    localparam int unsigned SlotW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests to this table
    input logic                                req_i,
    input logic                                write_i,
    input logic [    CLASS_W-1:0]              cls_i,
    input logic [    INDEX_W-1:0]              index_i,
    input logic [      WordW-1:0]              word_i,
    input logic [NUM_CLASSES-1:0][INDEX_W-1:0] track_i,

    // Contents, as the unit's tables hold them in the same cycle
    output logic [      WordW-1:0]            word_o   [NUM_CLASSES][Depth],
    output logic [NUM_CLASSES-1:0][Depth-1:0] written_o,

    // Completion of each request, and the word of a read of a written word
    output logic               done_o,
    output logic               read_known_o,
    output logic [CLASS_W-1:0] read_cls_o,
    output logic [  WordW-1:0] read_word_o
);

  localparam int unsigned Stages = 3;

  typedef struct packed {
    logic               write;
    logic [CLASS_W-1:0] cls;
    logic [INDEX_W-1:0] index;
    logic [WordW-1:0]   word;
    logic               known;
  } request_t;

  // ==========================================================================
  // Request pipeline
  // ==========================================================================
  // Only the proof relies on the initial value. The tables are not reset, so
  // neither is the model.
  logic     [     Stages-1:0]            valid_q;
  request_t [     Stages-1:0]            request_q;
  logic     [NUM_CLASSES-1:0][Depth-1:0] written_q = '0;
  logic     [      SlotW-1:0]            slot;
  logic                                  kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], req_i};
    end
  end

  assign slot = (Depth > 1) ? SlotW'(request_q[0].index) : '0;
  assign kept = (request_q[0].cls < CLASS_W'(NUM_CLASSES))
      && (Depth > 1 || request_q[0].index == track_i[request_q[0].cls]);

  // Readback as the table holds it before the request's own write lands
  always_ff @(posedge clk_i) begin
    request_q[0]       <= '{write: write_i, cls: cls_i, index: index_i, word: word_i, known: 1'b0};
    request_q[1]       <= request_q[0];
    request_q[1].word  <= word_o[request_q[0].cls][slot];
    request_q[1].known <= kept && written_q[request_q[0].cls][slot];
    for (int unsigned s = 2; s < Stages; s++) begin
      request_q[s] <= request_q[s-1];
    end
  end

  // ==========================================================================
  // Contents
  // ==========================================================================
  // A write lands one cycle after its request, as in the units, and is lost
  // when reset hits it before then.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (valid_q[0] && request_q[0].write && kept && request_q[0].cls == CLASS_W'(c)) begin
        word_o[c][slot]    <= request_q[0].word;
        written_q[c][slot] <= 1'b1;
      end
    end
  end

  assign written_o = written_q;
  assign done_o = valid_q[Stages-1];
  assign read_known_o = valid_q[Stages-1] && !request_q[Stages-1].write
      && request_q[Stages-1].known;
  assign read_cls_o = request_q[Stages-1].cls;
  assign read_word_o = request_q[Stages-1].word;

endmodule
