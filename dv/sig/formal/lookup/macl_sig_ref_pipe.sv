// ============================================================================
// macl_sig_ref_pipe.sv
// Delay line for the lookup checkers' reference stages
// ============================================================================

module macl_sig_ref_pipe #(
    parameter int unsigned Stages = 3,
    parameter type         data_t = logic,
    // Stages clear on reset, as the valid bits of the units do
    parameter bit          Reset  = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  data_t              data_i,
    output data_t [Stages-1:0] data_o
);

  data_t [Stages-1:0] data_q;

  // Stages without reset start from an unknown value, like the units' own
  // data registers. Yosys gives every field of data_t a register of its own,
  // which lets it merge a stage with a unit register that loads the same
  // word, and keeps the proofs fast.
  if (Reset) begin : g_reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_q <= '0;
      end else begin
        data_q <= {data_q[Stages-2:0], data_i};
      end
    end
  end else begin : g_hold
    logic unused_rst;

    assign unused_rst = rst_ni;

    always_ff @(posedge clk_i) begin
      data_q <= {data_q[Stages-2:0], data_i};
    end
  end

  assign data_o = data_q;

endmodule
