// ============================================================================
// macl_sig_record_store.sv
// Record FIFO split into flip-flop banks
// ============================================================================

`include "macl_assert.svh"

module macl_sig_record_store #(
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Depth  = 32,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ Width-1:0] data_i,
    output logic              full_o,
    input  logic              pop_i,
    output logic [ Width-1:0] data_o,
    output logic              empty_o,
    output logic [LevelW-1:0] level_o
);

  // --------------------------------------------------------------------------
  // Bank split
  // --------------------------------------------------------------------------
  // The flow refuses memories above MaxBankBits, so the word is cut into
  // column banks that each stay within it. Every bank sees the same push and
  // pop, and bank 0 supplies the flags.
  localparam int unsigned MaxBankBits = 4096;
  localparam int unsigned NumBanks = (Width * Depth + MaxBankBits - 1) / MaxBankBits;
  localparam int unsigned BankW = (Width + NumBanks - 1) / NumBanks;

  `MACL_ASSERT_STATIC(BankFitsLimit_A, BankW * Depth <= MaxBankBits)
  `MACL_ASSERT_STATIC(BanksCoverWord_A, (NumBanks - 1) * BankW < Width)

  logic [NumBanks-1:0] bank_full;
  logic [NumBanks-1:0] bank_empty;
  logic [NumBanks-1:0][LevelW-1:0] bank_level;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam int unsigned Low = b * BankW;
    localparam int unsigned ThisW = (b == NumBanks - 1) ? Width - Low : BankW;

    macl_fifo #(
        .Width(ThisW),
        .Depth(Depth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push_i),
        .data_i (data_i[Low+:ThisW]),
        .full_o (bank_full[b]),
        .pop_i  (pop_i),
        .data_o (data_o[Low+:ThisW]),
        .empty_o(bank_empty[b]),
        .level_o(bank_level[b])
    );
  end

  assign full_o  = bank_full[0];
  assign empty_o = bank_empty[0];
  assign level_o = bank_level[0];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT(
      BanksAgree_A,
      (bank_full == {NumBanks{full_o}}) && (bank_empty == {NumBanks{empty_o}}) && (bank_level == {NumBanks{level_o}}))
  `MACL_ASSERT(NoPushWhenFull_A, push_i |-> !full_o)
  `MACL_ASSERT(NoPopWhenEmpty_A, pop_i |-> !empty_o)

endmodule
