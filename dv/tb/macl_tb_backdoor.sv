// ============================================================================
// macl_tb_backdoor.sv
// Simulation preload of stride tables and actions
// ============================================================================

// The word and rule counts are held in variables, so Verilator keeps the
// copies as loops instead of unrolling 168 x 17 wide assignments.
// The testbench must name its macl_top instance dut. A build with the macro
// models has no behavioral arrays to write, so there a preload stops the test.
module macl_tb_backdoor
  import macl_pkg::*;
  import macl_tb_pkg::*;
#(
    parameter int unsigned RulesPerModule = macl_pkg::RULES_PER_MODULE,
    parameter int unsigned V6Strides      = macl_pkg::V6_STRIDES
) (
    input logic clk_i
);

  localparam int unsigned NumTables = V6Strides + MODULES_PER_BANK;
  localparam int unsigned BankRules = MODULES_PER_BANK * RulesPerModule;
  localparam int unsigned NumRules = NUM_BANKS * BankRules;

  macl_rule_compiler                 source;
  logic              [NUM_BANKS-1:0] bank_sel;
  logic              [ ACTION_W-1:0] actions    [NumRules];
  int unsigned                       words;
  int unsigned                       rules;
  event                              tables_go;
  event                              actions_go;

`ifndef MACL_MACRO_MODELS
  // --------------------------------------------------------------------------
  // Table copies
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar t = 0; t < NumTables; t++) begin : g_table
      always @(tables_go) begin
        if (bank_sel[b]) begin
          for (int unsigned w = 0; w < words; w++) begin
            dut.g_bank[b].u_stride_bank.g_table[t].u_ram.mem_q[w] =
                source.img[b][t][w][RulesPerModule-1:0];
          end
        end
      end
    end
  end

  always @(actions_go) begin
    for (int unsigned i = 0; i < rules; i++) begin
      if (bank_sel[i/BankRules]) dut.u_resolver.u_action_ram.mem_q[i] = actions[i];
    end
  end

`else
  always @(tables_go or actions_go) begin
    $display("TEST FAILED: backdoor preload in a build with the macro models");
    $fatal(1, "backdoor preload in a build with the macro models");
  end
`endif

  // --------------------------------------------------------------------------
  // Tasks
  // --------------------------------------------------------------------------
  task automatic load_tables(macl_rule_compiler image, logic [NUM_BANKS-1:0] banks);
    source   = image;
    bank_sel = banks;
    words    = TABLE_WORDS;
    ->tables_go;
    @(posedge clk_i);
  endtask

  task automatic load_actions(logic [ACTION_W-1:0] values[NumRules], logic [NUM_BANKS-1:0] banks);
    actions  = values;
    bank_sel = banks;
    rules    = NumRules;
    ->actions_go;
    @(posedge clk_i);
  endtask

endmodule
