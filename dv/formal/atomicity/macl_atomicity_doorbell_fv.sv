// ============================================================================
// macl_atomicity_doorbell_fv.sv
// Doorbell commit edge against the AXI handshakes
// ============================================================================

module macl_atomicity_doorbell_fv
  import macl_pkg::*;
  import macl_fv_pkg::*;
#(
    parameter int unsigned RulesPerModule = 2,
    parameter int unsigned V4Strides      = 3,
    parameter int unsigned V6Strides      = 6,
    parameter int unsigned BubbleSpacing  = 4,
    parameter int unsigned QueueDepth     = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input macl_fv_drive_t drive_i
);

  localparam logic [AXI_ADDR_W-1:0] AddrDefaultAction = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] AddrDoorbell = 12'h024;
  localparam logic [AXI_ADDR_W-1:0] AddrShadow = 12'h200;
  localparam int unsigned StageWords = 21;
  localparam logic [1:0] RespOkay = 2'b00;

  localparam logic [AXI_ADDR_W-1:0] StageBase = 12'h100;
  localparam int unsigned StageProto = 18;
  localparam int unsigned StageCheckerSel = 19;

  typedef logic [StageWords-1:0][AXI_DATA_W-1:0] stage_t;

  // Register bits of the staging words (interface specification, Section 9.2)
  function automatic logic [AXI_DATA_W-1:0] stage_bits(int unsigned word);
    if (word == StageProto) return 32'h0000_FFFF;
    if (word == StageCheckerSel) return 32'h0000_8F8F;
    return '1;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] merge(logic [AXI_DATA_W-1:0] old,
                                                  logic [AXI_DATA_W-1:0] value,
                                                  logic [3:0] strb);
    logic [AXI_DATA_W-1:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? value[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // ==========================================================================
  // Block under proof and the port-level model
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

  macl_atomicity_model #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .Complete      (1'b1)
  ) u_model (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sample_i    (1'b0),
      .key_valid_i (drive_i.key_valid),
      .key_ready_i (observe.key_ready),
      .key_data_i  (drive_i.key_data),
      .key_type_i  (drive_i.key_type),
      .res_valid_i (observe.res_valid),
      .res_ready_i (drive_i.res_ready),
      .res_hit_i   (observe.res_hit),
      .res_index_i (observe.res_index),
      .res_action_i(observe.res_action),
      .awvalid_i   (drive_i.awvalid),
      .awready_i   (observe.awready),
      .awaddr_i    (drive_i.awaddr),
      .wvalid_i    (drive_i.wvalid),
      .wready_i    (observe.wready),
      .wdata_i     (drive_i.wdata),
      .wstrb_i     (drive_i.wstrb),
      .bvalid_i    (observe.bvalid),
      .bready_i    (drive_i.bready),
      .bresp_i     (observe.bresp),
      .check_o     (),
      .pass_o      (),
      .racing_o    (),
      .complete_o  ()
  );

  // ==========================================================================
  // Write in progress, seen at the port
  // ==========================================================================
  logic                  rst_n;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  cmd_fire;
  logic                  aw_seen_q;
  logic                  taken_q;
  logic                  accepted_q;
  logic                  both_seen;
  logic                  doorbell;
  logic                  shadow;
  logic [AXI_DATA_W-1:0] data;
  stage_t                stage;
  macl_cmd_t             cmd;

  assign rst_n     = u_fv.u_dut.rst_n;
  assign aw_fire   = drive_i.awvalid && observe.awready;
  assign w_fire    = drive_i.wvalid && observe.wready;
  assign b_fire    = observe.bvalid && drive_i.bready;
  assign cmd_fire  = u_fv.u_dut.cmd_valid && u_fv.u_dut.cmd_ready;
  assign both_seen = aw_seen_q && u_model.w_seen_q;
  assign doorbell  = both_seen && u_model.wr_addr_q == AddrDoorbell;
  assign shadow    = both_seen && u_model.wr_addr_q[AXI_ADDR_W-1:7] == AddrShadow[AXI_ADDR_W-1:7]
      && u_model.wr_addr_q[1:0] == '0;
  assign data      = u_model.wr_data_q;
  assign stage     = u_model.stage_q;
  assign cmd       = u_fv.u_dut.cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_seen_q  <= 1'b0;
      taken_q    <= 1'b0;
      accepted_q <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_seen_q <= 1'b1;
      end else if (b_fire) begin
        aw_seen_q <= 1'b0;
      end
      if (cmd_fire) begin
        taken_q    <= 1'b1;
        accepted_q <= u_fv.u_dut.cmd_resp == ERR_NONE;
      end else if (b_fire) begin
        taken_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_ni && rst_n) begin
      // the engine takes a doorbell only after its AW and W handshakes, once
      assert (!cmd_fire || (doorbell && !taken_q));

      // B of a doorbell only after the engine took it, OKAY when accepted
      if (b_fire && doorbell) begin
        assert (taken_q);
        assert ((observe.bresp == RespOkay) == accepted_q);
      end

      // the command carries the doorbell and the staged rule
      if (cmd_fire) begin
        assert (cmd.opcode == macl_opcode_e'(data[27:24]));
        assert (cmd.index == RULE_IDX_W'(data[11:0]));
        assert (cmd.bank == data[16]);
        assert (cmd.mode == macl_mode_e'(data[20]));
        for (int k = 0; k < 4; k++) begin
          assert (cmd.rule.src_value[32*k+:32] == stage[k]);
          assert (cmd.rule.src_mask[32*k+:32] == stage[4+k]);
          assert (cmd.rule.dst_value[32*k+:32] == stage[8+k]);
          assert (cmd.rule.dst_mask[32*k+:32] == stage[12+k]);
        end
        assert ({cmd.rule.dport_value, cmd.rule.sport_value} == stage[16]);
        assert ({cmd.rule.dport_mask, cmd.rule.sport_mask} == stage[17]);
        assert ({cmd.rule.proto_mask, cmd.rule.proto_value} == stage[18][15:0]);
        assert (cmd.rule.sport_checker == stage[19][3:0]);
        assert (cmd.rule.sport_use_checker == stage[19][7]);
        assert (cmd.rule.dport_checker == stage[19][11:8]);
        assert (cmd.rule.dport_use_checker == stage[19][15]);
        assert (cmd.rule.action == stage[20]);
      end

      // DEFAULT_ACTION moves between the handshakes of its write
      if (both_seen && u_model.wr_addr_q == AddrDefaultAction) begin
        if (observe.bvalid) assert (observe.bresp == RespOkay);
        assert (u_fv.u_dut.default_action == merge(u_model.default_q, data, u_model.wr_strb_q));
      end else begin
        assert (u_fv.u_dut.default_action == u_model.default_q);
      end

      // slave state against the write in progress, for the induction
      assert (u_fv.u_dut.u_csr.aw_held_q == (aw_seen_q && !u_model.w_seen_q));
      assert (u_fv.u_dut.u_csr.w_held_q == (u_model.w_seen_q && !aw_seen_q));
      if (u_fv.u_dut.u_csr.aw_held_q) assert (u_fv.u_dut.u_csr.aw_addr_q == u_model.wr_addr_q);
      if (u_fv.u_dut.u_csr.w_held_q) begin
        assert (u_fv.u_dut.u_csr.w_data_q == data);
        assert (u_fv.u_dut.u_csr.w_strb_q == u_model.wr_strb_q);
      end
      assert (u_fv.u_dut.u_csr.db_pending_q == (doorbell && !taken_q));
      assert (observe.bvalid == (both_seen && (!doorbell || taken_q) &&
                                 !u_fv.u_dut.bounds_wr.valid));
      assert (u_fv.u_dut.bounds_wr.valid == (shadow && !observe.bvalid));
      assert (!(observe.awready && aw_seen_q));
      assert (!(observe.wready && u_model.w_seen_q));
      if (!doorbell) assert (!taken_q);
      if (observe.bvalid && u_model.wr_addr_q[1:0] != '0) assert (observe.bresp != RespOkay);
      if (observe.bvalid && doorbell) assert ((observe.bresp == RespOkay) == accepted_q);
      for (int k = 0; k < StageWords; k++) begin
        if (both_seen && u_model.wr_addr_q == StageBase + AXI_ADDR_W'(4 * k)) begin
          if (observe.bvalid) assert (observe.bresp == RespOkay);
          assert (u_fv.u_dut.u_csr.stage_q[k] == (merge(stage[k], data, u_model.wr_strb_q) &
                                                  stage_bits(k)));
        end else begin
          assert (u_fv.u_dut.u_csr.stage_q[k] == (stage[k] & stage_bits(k)));
        end
      end
      if (u_fv.u_dut.u_csr.db_pending_q) begin
        assert (u_fv.u_dut.u_csr.cmd_opcode_q == macl_opcode_e'(data[27:24]));
        assert (u_fv.u_dut.u_csr.cmd_index_q == RULE_IDX_W'(data[11:0]));
        assert (u_fv.u_dut.u_csr.cmd_bank_q == data[16]);
        assert (u_fv.u_dut.u_csr.cmd_mode_q == macl_mode_e'(data[20]));
      end
    end
  end

endmodule
