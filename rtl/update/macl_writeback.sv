// ============================================================================
// macl_writeback.sv
// Table initialization and write-back of the oldest entry
// ============================================================================

`include "macl_assert.svh"

module macl_writeback
  import macl_pkg::*;
  import macl_update_pkg::*;
#(
    parameter int unsigned RulesPerModule = RULES_PER_MODULE,
    parameter int unsigned V4Strides      = V4_STRIDES,
    parameter int unsigned V6Strides      = V6_STRIDES
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           go_i,
    input  logic                           head_valid_i,
    input  macl_entry_t                    head_i,
    input  logic         [4*V6Strides-1:0] head_value_i,
    input  logic         [4*V6Strides-1:0] head_mask_i,
    output logic                           req_o,
    output logic                           release_o,
    output logic                           init_done_o,
    output macl_tbl_wr_t [  NUM_BANKS-1:0] tbl_wr_k3_o,
    output macl_act_op_t                   act_op_o
);

  localparam int unsigned RowW = $clog2(RulesPerModule);
  localparam int unsigned NumTables = V6Strides + MODULES_PER_BANK;
  localparam int unsigned LastWord = STRIDE_VALUES - 1;

  // Table sets
  localparam logic [MAX_TABLES-1:0] AllTables = {MAX_TABLES{1'b1}} >> (MAX_TABLES - NumTables);
  localparam logic [MAX_TABLES-1:0] V6Tables = {MAX_TABLES{1'b1}} >> (MAX_TABLES - V6Strides);
  localparam logic [MAX_TABLES-1:0] V4Tables = {MAX_TABLES{1'b1}} >> (MAX_TABLES - V4Strides);
  localparam logic [MAX_TABLES-1:0] ValidTable0 = MAX_TABLES'(1) << V6Strides;
  localparam logic [MAX_TABLES-1:0] ValidTables = ValidTable0 | (ValidTable0 << 1);

  `MACL_ASSERT_STATIC(StrideSplit_A, V6Strides >= 2 * V4Strides)

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  macl_init_e                init_q;
  macl_nibble_t              word_q;

  logic         [BANK_W-1:0] head_bank;
  logic                      head_module;
  logic         [ ROW_W-1:0] head_column;

  assign head_bank   = head_i.index[RowW+1];
  assign head_module = head_i.index[RowW];
  assign head_column = ROW_W'(head_i.index[RowW-1:0]);

  // --------------------------------------------------------------------------
  // Column bits of the head rule at word_q
  // --------------------------------------------------------------------------
  logic [ V6Strides-1:0] column_bits;
  logic [MAX_TABLES-1:0] stride_tables;
  logic [MAX_TABLES-1:0] stride_bits;
  logic [MAX_TABLES-1:0] valid_table;

  for (genvar s = 0; s < V6Strides; s++) begin : g_stride
    assign column_bits[s] = macl_column_bit(
        word_q, head_value_i[s*STRIDE_W+:STRIDE_W], head_mask_i[s*STRIDE_W+:STRIDE_W]
    );
  end

  always_comb begin
    if (head_i.mode == MODE_IPV6) begin
      stride_tables = V6Tables;
      stride_bits   = MAX_TABLES'(column_bits);
    end else if (head_module) begin
      stride_tables = V4Tables << V4Strides;
      stride_bits   = MAX_TABLES'(column_bits[V4Strides-1:0]) << V4Strides;
    end else begin
      stride_tables = V4Tables;
      stride_bits   = MAX_TABLES'(column_bits[V4Strides-1:0]);
    end
    valid_table = ValidTable0 << head_module;
  end

  // --------------------------------------------------------------------------
  // Slot operation
  // --------------------------------------------------------------------------
  macl_tbl_wr_t [NUM_BANKS-1:0] wr_d;
  macl_act_op_t                 act_d;
  logic                         last_slot;

  always_comb begin
    wr_d      = '0;
    act_d     = '0;
    last_slot = 1'b0;

    unique case (init_q)
      INIT_ONES: begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          wr_d[b].valid       = 1'b1;
          wr_d[b].stride_word = macl_word_t'(PROBE_WORD);
          wr_d[b].valid_word  = macl_word_t'(PROBE_WORD);
          wr_d[b].all_columns = 1'b1;
          wr_d[b].table_en    = AllTables;
          wr_d[b].table_bit   = AllTables;
        end
      end

      INIT_VALID: begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          wr_d[b].valid       = 1'b1;
          wr_d[b].all_columns = 1'b1;
          wr_d[b].table_en    = ValidTables;
        end
      end

      default: begin
        act_d.index = head_i.index;
        act_d.data  = head_i.action;

        unique case (head_i.op)
          ENTRY_WRITE_RULE: begin
            wr_d[head_bank].valid       = 1'b1;
            wr_d[head_bank].stride_word = macl_word_t'(word_q);
            wr_d[head_bank].column      = head_column;
            wr_d[head_bank].table_en    = stride_tables;
            wr_d[head_bank].table_bit   = stride_bits;
            if (word_q == '0 || word_q == macl_nibble_t'(LastWord)) begin
              wr_d[head_bank].table_en = stride_tables | valid_table;
            end
            if (word_q == macl_nibble_t'(LastWord)) begin
              wr_d[head_bank].table_bit = stride_bits | valid_table;
            end
            act_d.write = (word_q == '0);
            last_slot   = (word_q == macl_nibble_t'(LastWord));
          end

          ENTRY_DELETE_RULE: begin
            wr_d[head_bank].valid    = 1'b1;
            wr_d[head_bank].column   = head_column;
            wr_d[head_bank].table_en = valid_table;
            last_slot                = 1'b1;
          end

          ENTRY_WRITE_ACTION: begin
            act_d.write = 1'b1;
            last_slot   = 1'b1;
          end

          default: begin
            wr_d[head_bank].valid       = 1'b1;
            wr_d[head_bank].all_columns = 1'b1;
            wr_d[head_bank].table_en    = ValidTables;
            last_slot                   = 1'b1;
          end
        endcase

        if (!head_valid_i) begin
          wr_d      = '0;
          act_d     = '0;
          last_slot = 1'b0;
        end
      end
    endcase
  end

  assign init_done_o = (init_q == INIT_DONE);
  assign req_o       = !init_done_o || head_valid_i;
  assign release_o   = go_i && init_done_o && head_valid_i && last_slot;
  assign act_op_o    = go_i ? act_d : '0;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= INIT_ONES;
      word_q      <= '0;
      tbl_wr_k3_o <= '0;
    end else begin
      tbl_wr_k3_o <= go_i ? wr_d : '0;

      if (go_i) begin
        unique case (init_q)
          INIT_ONES:  init_q <= INIT_VALID;
          INIT_VALID: init_q <= INIT_DONE;
          default:    init_q <= INIT_DONE;
        endcase
      end

      if (go_i && init_done_o && head_valid_i && head_i.op == ENTRY_WRITE_RULE) begin
        word_q <= last_slot ? '0 : word_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT(GoOnlyOnRequest_A, go_i |-> req_o)
  `MACL_ASSERT(ReleaseAfterLastSlot_A,
               release_o |-> head_i.op != ENTRY_WRITE_RULE || word_q == macl_nibble_t'(LastWord))
  `MACL_ASSERT(WordIdleBetweenRules_A,
               word_q != '0 |-> head_valid_i && head_i.op == ENTRY_WRITE_RULE)
  `MACL_ASSERT(InitBeforeWriteBack_A, !init_done_o |-> !act_op_o.write)
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    `MACL_ASSERT_KNOWN(TableWriteValidKnown_A, tbl_wr_k3_o[b].valid)
  end

endmodule
