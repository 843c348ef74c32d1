// ============================================================================
// macl_tb_backdoor.sv
// Simulation preload of stride tables and actions
// ============================================================================

// The testbench must name its macl_top instance dut, which the references
// below reach by upward name resolution.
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
  localparam int unsigned NumRules = NUM_BANKS * MODULES_PER_BANK * RulesPerModule;

  logic [RulesPerModule-1:0] image_q    [NUM_BANKS] [NumTables][TABLE_WORDS];
  logic [     NUM_BANKS-1:0] bank_sel;
  logic [      ACTION_W-1:0] actions    [ NumRules];
  event                      tables_go;
  event                      actions_go;

  // --------------------------------------------------------------------------
  // Table copies
  // --------------------------------------------------------------------------
  // One array assignment per table keeps the generated simulator small.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar t = 0; t < NumTables; t++) begin : g_table
      always @(tables_go) begin
        if (bank_sel[b]) dut.g_bank[b].u_stride_bank.g_table[t].u_ram.mem_q = image_q[b][t];
      end
    end
  end

  always @(actions_go) begin
    for (int i = 0; i < NumRules; i++) begin
      if (bank_sel[i/(MODULES_PER_BANK*RulesPerModule)]) begin
        dut.u_resolver.u_action_ram.mem_q[i] = actions[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tasks
  // --------------------------------------------------------------------------
  task automatic load_tables(macl_rule_compiler image, logic [NUM_BANKS-1:0] banks);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!banks[b]) continue;
      for (int t = 0; t < NumTables; t++) begin
        for (int w = 0; w < TABLE_WORDS; w++)
        image_q[b][t][w] = image.img[b][t][w][RulesPerModule-1:0];
      end
    end
    bank_sel = banks;
    ->tables_go;
    @(posedge clk_i);
  endtask

  task automatic load_actions(logic [ACTION_W-1:0] values[NumRules], logic [NUM_BANKS-1:0] banks);
    actions  = values;
    bank_sel = banks;
    ->actions_go;
    @(posedge clk_i);
  endtask

endmodule
