// ============================================================================
// macl_csr.sv
// AXI4-Lite registers, doorbell and interrupt
// ============================================================================

`include "macl_assert.svh"

module macl_csr
  import macl_pkg::*;
#(
  parameter int unsigned RulesPerModule = macl_pkg::RULES_PER_MODULE,
  parameter int unsigned V4Strides      = macl_pkg::V4_STRIDES,
  parameter int unsigned V6Strides      = macl_pkg::V6_STRIDES,
  parameter int unsigned BubbleSpacing  = macl_pkg::BUBBLE_SPACING,
  parameter int unsigned QueueDepth     = macl_pkg::QUEUE_DEPTH
) (
  input logic clk_i,
  input logic rst_ni,

  // AXI4-Lite slave
  input  logic                  s_axi_awvalid_i,
  output logic                  s_axi_awready_o,
  input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
  input  logic [           2:0] s_axi_awprot_i,
  input  logic                  s_axi_wvalid_i,
  output logic                  s_axi_wready_o,
  input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
  input  logic [           3:0] s_axi_wstrb_i,
  output logic                  s_axi_bvalid_o,
  input  logic                  s_axi_bready_i,
  output logic [           1:0] s_axi_bresp_o,
  input  logic                  s_axi_arvalid_i,
  output logic                  s_axi_arready_o,
  input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
  input  logic [           2:0] s_axi_arprot_i,
  output logic                  s_axi_rvalid_o,
  input  logic                  s_axi_rready_i,
  output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
  output logic [           1:0] s_axi_rresp_o,

  // Doorbell command
  output logic      cmd_valid_o,
  output macl_cmd_t cmd_o,
  input  logic      cmd_ready_i,
  input  macl_err_e cmd_resp_i,

  // Checker bounds
  output macl_bounds_wr_t                         bounds_wr_o,
  input  macl_bounds_t    [1:0][NUM_CHECKERS-1:0] bounds_shadow_i,
  input  macl_bounds_t    [1:0][NUM_CHECKERS-1:0] bounds_active_i,

  // Readback and engine status
  input  macl_rb_t                   rb_i,
  output logic                       rb_release_o,
  input  logic       [  QUEUE_W-1:0] queue_level_i,
  input  logic                       busy_i,
  input  macl_mode_e [NUM_BANKS-1:0] bank_mode_i,
  input  logic                       init_done_i,

  // Configuration
  output macl_action_t default_action_o,
  output logic         intake_en_o,
  output logic         irq_o
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  // verible-verilog-format: off
  localparam logic [AXI_ADDR_W-1:0] AddrId = 12'h000;
  localparam logic [AXI_ADDR_W-1:0] AddrConfig = 12'h004;
  localparam logic [AXI_ADDR_W-1:0] AddrCtrl = 12'h008;
  localparam logic [AXI_ADDR_W-1:0] AddrStatus = 12'h00C;
  localparam logic [AXI_ADDR_W-1:0] AddrError = 12'h010;
  localparam logic [AXI_ADDR_W-1:0] AddrErrorCode = 12'h014;
  localparam logic [AXI_ADDR_W-1:0] AddrIrqStatus = 12'h018;
  localparam logic [AXI_ADDR_W-1:0] AddrIrqEnable = 12'h01C;
  localparam logic [AXI_ADDR_W-1:0] AddrDefaultAction = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] AddrDoorbell = 12'h024;
  localparam logic [AXI_ADDR_W-1:0] AddrRbCtrl = 12'h028;
  localparam logic [AXI_ADDR_W-1:0] AddrRbStatus = 12'h02C;

  // Staging words from 0x100, readback copies from 0x180
  localparam logic [3:0] PageStaging = 4'h1;
  localparam logic [3:0] PageCheckers = 4'h2;
  localparam int unsigned StageWords = 21;
  localparam int unsigned StageSrcValue = 0;
  localparam int unsigned StageSrcMask = 4;
  localparam int unsigned StageDstValue = 8;
  localparam int unsigned StageDstMask = 12;
  localparam int unsigned StagePortValue = 16;
  localparam int unsigned StagePortMask = 17;
  localparam int unsigned StageProto = 18;
  localparam int unsigned StageCheckerSel = 19;
  localparam int unsigned StageAction = 20;

  // Implemented bits, the rest read 0
  localparam logic [31:0] ProtoBits = 32'h0000_FFFF;
  localparam logic [31:0] CheckerSelBits = 32'h0000_8F8F;

  localparam logic [31:0] IdValue = 32'h4D41_434C;
  localparam logic [31:0] ConfigValue = {
    8'(BubbleSpacing), 4'(QueueDepth), 8'(V6Strides), 8'(V4Strides), 4'($clog2(RulesPerModule))
  };

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // IRQ_STATUS bits
  localparam int unsigned IrqRbDone = 0;
  localparam int unsigned IrqCmdError = 1;
  localparam int unsigned IrqQueueEmpty = 2;
  // verible-verilog-format: on

  typedef logic [StageWords-1:0][31:0] stage_words_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] byte_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    return (old & ~strobe_mask(strb)) | (data & strobe_mask(strb));
  endfunction

  function automatic macl_rule_t words_to_rule(stage_words_t words);
    macl_rule_t rule;
    for (int k = 0; k < 4; k++) begin
      rule.src_value[32*k+:32] = words[StageSrcValue+k];
      rule.src_mask[32*k+:32]  = words[StageSrcMask+k];
      rule.dst_value[32*k+:32] = words[StageDstValue+k];
      rule.dst_mask[32*k+:32]  = words[StageDstMask+k];
    end
    rule.sport_value       = words[StagePortValue][15:0];
    rule.dport_value       = words[StagePortValue][31:16];
    rule.sport_mask        = words[StagePortMask][15:0];
    rule.dport_mask        = words[StagePortMask][31:16];
    rule.proto_value       = words[StageProto][7:0];
    rule.proto_mask        = words[StageProto][15:8];
    rule.sport_checker     = words[StageCheckerSel][3:0];
    rule.sport_use_checker = words[StageCheckerSel][7];
    rule.dport_checker     = words[StageCheckerSel][11:8];
    rule.dport_use_checker = words[StageCheckerSel][15];
    rule.action            = words[StageAction];
    return rule;
  endfunction

  function automatic stage_words_t rule_to_words(macl_rule_t rule);
    stage_words_t words;
    words = '0;
    for (int k = 0; k < 4; k++) begin
      words[StageSrcValue+k] = rule.src_value[32*k+:32];
      words[StageSrcMask+k]  = rule.src_mask[32*k+:32];
      words[StageDstValue+k] = rule.dst_value[32*k+:32];
      words[StageDstMask+k]  = rule.dst_mask[32*k+:32];
    end
    words[StagePortValue]        = {rule.dport_value, rule.sport_value};
    words[StagePortMask]         = {rule.dport_mask, rule.sport_mask};
    words[StageProto][15:0]      = {rule.proto_mask, rule.proto_value};
    words[StageCheckerSel][3:0]  = rule.sport_checker;
    words[StageCheckerSel][7]    = rule.sport_use_checker;
    words[StageCheckerSel][11:8] = rule.dport_checker;
    words[StageCheckerSel][15]   = rule.dport_use_checker;
    words[StageAction]           = rule.action;
    return words;
  endfunction

  function automatic logic [31:0] stage_bits(int unsigned word);
    if (word == StageProto) begin
      return ProtoBits;
    end else if (word == StageCheckerSel) begin
      return CheckerSelBits;
    end
    return '1;
  endfunction

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------
  logic                  awready_q;
  logic                  wready_q;
  logic                  aw_held_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic                  w_held_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic                  bvalid_q;
  logic [           1:0] bresp_q;
  logic                  db_pending_q;

  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  cmd_fire;
  logic                  wr_exec;
  logic [AXI_ADDR_W-1:0] wr_addr;
  logic [AXI_DATA_W-1:0] wr_data;
  logic [           3:0] wr_strb;

  logic                  aw_held_d;
  logic                  w_held_d;
  logic                  bvalid_d;
  logic                  db_pending_d;

  assign aw_fire  = s_axi_awvalid_i && awready_q;
  assign w_fire   = s_axi_wvalid_i && wready_q;
  assign b_fire   = bvalid_q && s_axi_bready_i;
  assign cmd_fire = db_pending_q && cmd_ready_i;

  // A write executes on the edge that completes its second half
  assign wr_exec  = (aw_held_q || aw_fire) && (w_held_q || w_fire);
  assign wr_addr  = aw_held_q ? aw_addr_q : s_axi_awaddr_i;
  assign wr_data  = w_held_q ? w_data_q : s_axi_wdata_i;
  assign wr_strb  = w_held_q ? w_strb_q : s_axi_wstrb_i;

  // Write decode
  logic       wr_aligned;
  logic       wr_staging;
  logic       wr_shadow;
  logic       wr_doorbell;
  logic       wr_rb_ctrl;
  logic       wr_ctrl;
  logic       wr_error;
  logic       wr_irq_status;
  logic       wr_irq_enable;
  logic       wr_default_action;
  logic       wr_valid;
  logic       wr_direct;
  logic [4:0] wr_stage_word;

  assign wr_aligned = (wr_addr[1:0] == 2'b00);
  assign wr_stage_word = wr_addr[6:2];
  assign wr_staging = wr_aligned && wr_addr[11:8] == PageStaging && !wr_addr[7]
      && wr_stage_word < 5'(StageWords);
  assign wr_shadow = wr_aligned && wr_addr[11:8] == PageCheckers && !wr_addr[7];
  assign wr_doorbell = (wr_addr == AddrDoorbell);
  assign wr_rb_ctrl = (wr_addr == AddrRbCtrl);
  assign wr_ctrl = (wr_addr == AddrCtrl);
  assign wr_error = (wr_addr == AddrError);
  assign wr_irq_status = (wr_addr == AddrIrqStatus);
  assign wr_irq_enable = (wr_addr == AddrIrqEnable);
  assign wr_default_action = (wr_addr == AddrDefaultAction);
  assign wr_valid = wr_staging || wr_shadow || wr_doorbell || wr_rb_ctrl || wr_ctrl || wr_error
      || wr_irq_status || wr_irq_enable || wr_default_action;

  // Every write but DOORBELL and the shadow bounds is answered on the next edge
  assign wr_direct = !wr_doorbell && !wr_shadow;

  macl_bounds_wr_t bounds_wr_d;
  macl_bounds_wr_t bounds_wr_q;

  always_comb begin
    aw_held_d    = (aw_held_q || aw_fire) && !wr_exec;
    w_held_d     = (w_held_q || w_fire) && !wr_exec;
    db_pending_d = (db_pending_q && !cmd_fire) || (wr_exec && wr_doorbell);
    bvalid_d     = (bvalid_q && !b_fire) || (wr_exec && wr_direct) || cmd_fire || bounds_wr_q.valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_q    <= 1'b0;
      wready_q     <= 1'b0;
      aw_held_q    <= 1'b0;
      w_held_q     <= 1'b0;
      bvalid_q     <= 1'b0;
      db_pending_q <= 1'b0;
    end else begin
      awready_q    <= !aw_held_d && !bvalid_d && !db_pending_d && !bounds_wr_d.valid;
      wready_q     <= !w_held_d && !bvalid_d && !db_pending_d && !bounds_wr_d.valid;
      aw_held_q    <= aw_held_d;
      w_held_q     <= w_held_d;
      bvalid_q     <= bvalid_d;
      db_pending_q <= db_pending_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bresp_q   <= RespOkay;
    end else begin
      if (aw_fire && !wr_exec) begin
        aw_addr_q <= s_axi_awaddr_i;
      end
      if (w_fire && !wr_exec) begin
        w_data_q <= s_axi_wdata_i;
        w_strb_q <= s_axi_wstrb_i;
      end
      if (cmd_fire) begin
        bresp_q <= (cmd_resp_i == ERR_NONE) ? RespOkay : RespSlvErr;
      end else if (wr_exec && !wr_doorbell) begin
        bresp_q <= wr_valid ? RespOkay : RespSlvErr;
      end
    end
  end

  assign s_axi_awready_o = awready_q;
  assign s_axi_wready_o  = wready_q;
  assign s_axi_bvalid_o  = bvalid_q;
  assign s_axi_bresp_o   = bresp_q;

  // --------------------------------------------------------------------------
  // Doorbell
  // --------------------------------------------------------------------------
  // The rule comes straight from the staging words. They cannot change while
  // the command waits because the write channel is closed until its B.
  macl_opcode_e              cmd_opcode_q;
  macl_index_t               cmd_index_q;
  logic         [BANK_W-1:0] cmd_bank_q;
  macl_mode_e                cmd_mode_q;
  stage_words_t              stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_opcode_q <= OP_NONE;
      cmd_index_q  <= '0;
      cmd_bank_q   <= '0;
      cmd_mode_q   <= MODE_IPV4;
    end else if (wr_exec && wr_doorbell) begin
      cmd_opcode_q <= macl_opcode_e'(wr_data[27:24]);
      cmd_index_q  <= wr_data[11:0];
      cmd_bank_q   <= wr_data[16];
      cmd_mode_q   <= macl_mode_e'(wr_data[20]);
    end
  end

  always_comb begin
    cmd_o        = '0;
    cmd_o.opcode = cmd_opcode_q;
    cmd_o.index  = cmd_index_q;
    cmd_o.bank   = cmd_bank_q;
    cmd_o.mode   = cmd_mode_q;
    cmd_o.rule   = words_to_rule(stage_q);
  end

  assign cmd_valid_o = db_pending_q;

  // --------------------------------------------------------------------------
  // Control and staging registers
  // --------------------------------------------------------------------------
  logic               intake_en_q;
  logic         [2:0] irq_enable_q;
  macl_action_t       default_action_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_en_q      <= 1'b1;
      irq_enable_q     <= '0;
      default_action_q <= '0;
    end else if (wr_exec) begin
      if (wr_ctrl && wr_strb[0]) begin
        intake_en_q <= wr_data[0];
      end
      if (wr_irq_enable && wr_strb[0]) begin
        irq_enable_q <= wr_data[2:0];
      end
      if (wr_default_action) begin
        default_action_q <= byte_merge(default_action_q, wr_data, wr_strb);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (wr_exec && wr_staging) begin
      for (int word = 0; word < StageWords; word++) begin
        if (wr_stage_word == 5'(word)) begin
          stage_q[word] <= byte_merge(stage_q[word], wr_data, wr_strb) & stage_bits(word);
        end
      end
    end
  end

  assign intake_en_o      = intake_en_q;
  assign default_action_o = default_action_q;

  // --------------------------------------------------------------------------
  // Shadow bounds and readback release
  // --------------------------------------------------------------------------
  macl_dir_e                    shadow_dir;
  logic         [CHECKER_W-1:0] shadow_checker;
  macl_bounds_t                 shadow_bounds;

  assign shadow_dir = macl_dir_e'(wr_addr[6]);
  assign shadow_checker = wr_addr[5:2];
  assign shadow_bounds = byte_merge(bounds_shadow_i[shadow_dir][shadow_checker], wr_data, wr_strb);
  assign bounds_wr_d = macl_bounds_wr_t'({
    wr_exec && wr_shadow, shadow_dir, shadow_checker, shadow_bounds
  });

  // The merged bound is registered, so no AXI input reaches the range bank in
  // the same cycle. B waits one cycle for it, and the write channel stays
  // closed meanwhile, so the next merge reads the updated shadow set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bounds_wr_q <= '0;
    end else begin
      bounds_wr_q.valid <= bounds_wr_d.valid;
      if (bounds_wr_d.valid) begin
        bounds_wr_q.dir        <= bounds_wr_d.dir;
        bounds_wr_q.checker_id <= bounds_wr_d.checker_id;
        bounds_wr_q.bounds     <= bounds_wr_d.bounds;
      end
    end
  end

  assign bounds_wr_o  = bounds_wr_q;

  assign rb_release_o = wr_exec && wr_rb_ctrl && wr_data[0];

  // --------------------------------------------------------------------------
  // Error and interrupt status
  // --------------------------------------------------------------------------
  logic           [        3:0] error_q;
  logic           [        3:0] error_d;
  macl_err_e                    error_code_q;
  logic           [        2:0] irq_status_q;
  logic           [        2:0] irq_status_d;
  logic           [QUEUE_W-1:0] queue_level_q;
  macl_rb_state_e               rb_state_q;
  logic                         irq_q;
  logic                         cmd_error;
  logic                         queue_drained;
  logic                         rb_ended;

  assign cmd_error = cmd_fire && (cmd_resp_i != ERR_NONE);
  assign queue_drained = (queue_level_q != '0) && (queue_level_i == '0);
  assign rb_ended = (rb_i.state == RB_DONE || rb_i.state == RB_SUPERSEDED)
      && !(rb_state_q == RB_DONE || rb_state_q == RB_SUPERSEDED);

  // A status event on the edge of a W1C write wins over the clear
  always_comb begin
    error_d = error_q;
    if (wr_exec && wr_error) begin
      error_d = error_q & ~(wr_data[3:0] &{4{wr_strb[0]}});
    end
    if (cmd_error) begin
      case (cmd_resp_i)
        ERR_QUEUE_FULL:    error_d[0] = 1'b1;
        ERR_READBACK_BUSY: error_d[1] = 1'b1;
        ERR_BAD_INDEX:     error_d[2] = 1'b1;
        ERR_BAD_OPCODE:    error_d[3] = 1'b1;
        default:           ;
      endcase
    end

    irq_status_d = irq_status_q;
    if (wr_exec && wr_irq_status) begin
      irq_status_d = irq_status_q & ~(wr_data[2:0] &{3{wr_strb[0]}});
    end
    if (rb_ended) begin
      irq_status_d[IrqRbDone] = 1'b1;
    end
    if (cmd_error) begin
      irq_status_d[IrqCmdError] = 1'b1;
    end
    if (queue_drained) begin
      irq_status_d[IrqQueueEmpty] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q       <= '0;
      error_code_q  <= ERR_NONE;
      irq_status_q  <= '0;
      queue_level_q <= '0;
      rb_state_q    <= RB_IDLE;
      irq_q         <= 1'b0;
    end else begin
      error_q       <= error_d;
      irq_status_q  <= irq_status_d;
      queue_level_q <= queue_level_i;
      rb_state_q    <= rb_i.state;
      irq_q         <= |(irq_status_q & irq_enable_q);
      if (cmd_error) begin
        error_code_q <= cmd_resp_i;
      end
    end
  end

  assign irq_o = irq_q;

  // --------------------------------------------------------------------------
  // Read channel
  // --------------------------------------------------------------------------
  logic                          arready_q;
  logic                          rvalid_q;
  logic         [AXI_DATA_W-1:0] rdata_q;
  logic         [           1:0] rresp_q;
  logic                          ar_fire;
  logic                          r_fire;
  logic                          rvalid_d;

  logic                          rd_mapped;
  logic         [          31:0] rd_value;
  logic         [           4:0] rd_stage_word;
  stage_words_t                  rb_words;

  assign ar_fire       = s_axi_arvalid_i && arready_q;
  assign r_fire        = rvalid_q && s_axi_rready_i;
  assign rvalid_d      = (rvalid_q && !r_fire) || ar_fire;

  assign rd_stage_word = s_axi_araddr_i[6:2];
  assign rb_words      = rule_to_words(rb_i.rule);

  // Read decode, sampled on the AR edge so a write on that edge is not seen
  always_comb begin
    rd_mapped = 1'b1;
    rd_value  = '0;
    if (s_axi_araddr_i[1:0] != 2'b00) begin
      rd_mapped = 1'b0;
    end else if (s_axi_araddr_i[11:8] == PageStaging) begin
      if (rd_stage_word >= 5'(StageWords)) begin
        rd_mapped = 1'b0;
      end else if (s_axi_araddr_i[7]) begin
        rd_value = rb_words[rd_stage_word];
      end else begin
        rd_value = stage_q[rd_stage_word];
      end
    end else if (s_axi_araddr_i[11:8] == PageCheckers) begin
      if (s_axi_araddr_i[7]) begin
        rd_value = bounds_active_i[s_axi_araddr_i[6]][s_axi_araddr_i[5:2]];
      end else begin
        rd_value = bounds_shadow_i[s_axi_araddr_i[6]][s_axi_araddr_i[5:2]];
      end
    end else begin
      case (s_axi_araddr_i)
        AddrId:            rd_value = IdValue;
        AddrConfig:        rd_value = ConfigValue;
        AddrCtrl:          rd_value[0] = intake_en_q;
        AddrStatus: begin
          rd_value[2:0] = 3'(queue_level_i);
          rd_value[3]   = busy_i;
          rd_value[4]   = init_done_i;
          rd_value[6:5] = rb_i.state;
          rd_value[8]   = bank_mode_i[0];
          rd_value[9]   = bank_mode_i[1];
        end
        AddrError:         rd_value[3:0] = error_q;
        AddrErrorCode:     rd_value[2:0] = error_code_q;
        AddrIrqStatus:     rd_value[2:0] = irq_status_q;
        AddrIrqEnable:     rd_value[2:0] = irq_enable_q;
        AddrDefaultAction: rd_value = default_action_q;
        AddrDoorbell:      rd_value = '0;
        AddrRbCtrl:        rd_value = '0;
        AddrRbStatus: begin
          rd_value[1:0]   = rb_i.state;
          rd_value[2]     = rb_i.rule_valid;
          rd_value[3]     = rb_i.mode;
          rd_value[27:16] = rb_i.index;
        end
        default:           rd_mapped = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RespOkay;
    end else begin
      arready_q <= !rvalid_d;
      rvalid_q  <= rvalid_d;
      if (ar_fire) begin
        rdata_q <= rd_value;
        rresp_q <= rd_mapped ? RespOkay : RespSlvErr;
      end
    end
  end

  assign s_axi_arready_o = arready_q;
  assign s_axi_rvalid_o  = rvalid_q;
  assign s_axi_rdata_o   = rdata_q;
  assign s_axi_rresp_o   = rresp_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(AwReadyKnown_A, s_axi_awready_o)
  `MACL_ASSERT_KNOWN(WReadyKnown_A, s_axi_wready_o)
  `MACL_ASSERT_KNOWN(BValidKnown_A, s_axi_bvalid_o)
  `MACL_ASSERT_KNOWN(ArReadyKnown_A, s_axi_arready_o)
  `MACL_ASSERT_KNOWN(RValidKnown_A, s_axi_rvalid_o)
  `MACL_ASSERT_KNOWN(CmdValidKnown_A, cmd_valid_o)
  `MACL_ASSERT_KNOWN(IrqKnown_A, irq_o)

  `MACL_ASSERT_HANDSHAKE(BChannel_A, s_axi_bvalid_o, s_axi_bready_i, s_axi_bresp_o)
  `MACL_ASSERT_HANDSHAKE(RChannel_A, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rdata_o, s_axi_rresp_o})
  `MACL_ASSERT_HANDSHAKE(Cmd_A, cmd_valid_o, cmd_ready_i, cmd_o)

  `MACL_ASSERT(CmdRespCode_A, cmd_fire |-> cmd_resp_i <= ERR_BAD_OPCODE)
  `MACL_ASSERT(
      OneWriteInFlight_A,
      (s_axi_bvalid_o || cmd_valid_o || bounds_wr_o.valid) |-> !s_axi_awready_o && !s_axi_wready_o)
  `MACL_ASSERT(ShadowBeforeB_A, bounds_wr_o.valid |-> !s_axi_bvalid_o ##1 s_axi_bvalid_o)
  `MACL_ASSERT(OneReadInFlight_A, s_axi_rvalid_o |-> !s_axi_arready_o)

`ifdef MACL_ASSERTIONS_ON
  // Outstanding requests counted from the port handshakes alone
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(s_axi_awvalid_i && s_axi_awready_o)
          - 2'(s_axi_bvalid_o && s_axi_bready_i);
      w_open_q <= w_open_q + 2'(s_axi_wvalid_i && s_axi_wready_o)
          - 2'(s_axi_bvalid_o && s_axi_bready_i);
      ar_open_q <= ar_open_q + 2'(s_axi_arvalid_i && s_axi_arready_o)
          - 2'(s_axi_rvalid_o && s_axi_rready_i);
    end
  end

  `MACL_ASSERT(BOnRequest_A, s_axi_bvalid_o |-> aw_open_q == 2'd1 && w_open_q == 2'd1)
  `MACL_ASSERT(ROnRequest_A, s_axi_rvalid_o |-> ar_open_q == 2'd1)
  `MACL_ASSERT(WriteOpenBound_A, aw_open_q <= 2'd1 && w_open_q <= 2'd1)
  `MACL_ASSERT(ReadOpenBound_A, ar_open_q <= 2'd1)
`endif

  `MACL_COVER(AwBeforeW_C, aw_fire && !w_fire && !w_held_q)
  `MACL_COVER(WBeforeAw_C, w_fire && !aw_fire && !aw_held_q)
  `MACL_COVER(AwWTogether_C, aw_fire && w_fire)
  `MACL_COVER(DoorbellError_C, cmd_error)

  // awprot and arprot carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axi_awprot_i, s_axi_arprot_i};

endmodule
