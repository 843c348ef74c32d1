// ============================================================================
// tb_common.sv
// Testbench of the RAM wrappers, FIFO, delay and reset synchronizer
// ============================================================================

`include "macl_assert.svh"

module tb_common;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // The RAM sizes tile several macros when MACL_MACRO_MODELS is defined.
  localparam int unsigned RegWidth = 264;
  localparam int unsigned RegDepth = 17;
  localparam int unsigned RegAddrW = $clog2(RegDepth);
  localparam int unsigned SpWidth = 32;
  localparam int unsigned SpDepth = 4096;
  localparam int unsigned SpAddrW = $clog2(SpDepth);
  localparam int unsigned FifoWidth = 63;
  localparam int unsigned FifoDepth = 17;
  localparam int unsigned SmallDepth = 4;
  localparam int unsigned DelayWidth = 8;
  localparam int unsigned DelayDepth = 3;
  localparam int unsigned SyncStages = 2;
  localparam int unsigned Watchdog = 200_000;

  // --------------------------------------------------------------------------
  // Clock, reset and watchdog
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni;
  int unsigned cycle = 0;
  int unsigned checks;

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // --------------------------------------------------------------------------
  // Devices under test
  // --------------------------------------------------------------------------
  logic                reg_ren;
  logic [RegAddrW-1:0] reg_raddr;
  logic [RegWidth-1:0] reg_rdata;
  logic                reg_wen;
  logic [RegAddrW-1:0] reg_waddr;
  logic [RegWidth-1:0] reg_wdata;
  logic [RegWidth-1:0] reg_wmask;

  macl_ram_1r1w #(
      .Width(RegWidth),
      .Depth(RegDepth)
  ) u_ram_1r1w (
      .clk_i  (clk_i),
      .ren_i  (reg_ren),
      .raddr_i(reg_raddr),
      .rdata_o(reg_rdata),
      .wen_i  (reg_wen),
      .waddr_i(reg_waddr),
      .wdata_i(reg_wdata),
      .wmask_i(reg_wmask)
  );

  logic               sp_en;
  logic               sp_we;
  logic [SpAddrW-1:0] sp_addr;
  logic [SpWidth-1:0] sp_wdata;
  logic [SpWidth-1:0] sp_rdata;

  macl_ram_1rw #(
      .Width(SpWidth),
      .Depth(SpDepth)
  ) u_ram_1rw (
      .clk_i  (clk_i),
      .en_i   (sp_en),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  logic [                     1:0]                fifo_push;
  logic [                     1:0]                fifo_pop;
  logic [                     1:0][FifoWidth-1:0] fifo_wdata;
  logic [                     1:0][FifoWidth-1:0] fifo_rdata;
  logic [                     1:0]                fifo_full;
  logic [                     1:0]                fifo_empty;
  logic [ $clog2(FifoDepth+1)-1:0]                fifo_level;
  logic [$clog2(SmallDepth+1)-1:0]                small_level;

  macl_fifo #(
      .Width(FifoWidth),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push[0]),
      .data_i (fifo_wdata[0]),
      .full_o (fifo_full[0]),
      .pop_i  (fifo_pop[0]),
      .data_o (fifo_rdata[0]),
      .empty_o(fifo_empty[0]),
      .level_o(fifo_level)
  );

  macl_fifo #(
      .Width(FifoWidth),
      .Depth(SmallDepth)
  ) u_fifo_small (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push[1]),
      .data_i (fifo_wdata[1]),
      .full_o (fifo_full[1]),
      .pop_i  (fifo_pop[1]),
      .data_o (fifo_rdata[1]),
      .empty_o(fifo_empty[1]),
      .level_o(small_level)
  );

  logic [DelayWidth-1:0] delay_d;
  logic [DelayWidth-1:0] delay_q;

  macl_delay #(
      .Width(DelayWidth),
      .Depth(DelayDepth)
  ) u_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (delay_d),
      .q_o   (delay_q)
  );

  logic sync_rst_ni;
  logic sync_rst_no;

  macl_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(sync_rst_ni),
      .rst_no(sync_rst_no)
  );

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [RegWidth-1:0] random_word();
    logic [RegWidth-1:0] word;
    for (int i = 0; i < RegWidth; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word;
  endfunction

  function automatic logic [RegWidth-1:0] random_mask();
    logic [RegWidth-1:0] mask;
    case ($urandom_range(
        3
    ))
      0: mask = '1;
      1: mask = RegWidth'(1) << $urandom_range(RegWidth - 1);
      2: mask = '0;
      default: mask = random_word();
    endcase
    return mask;
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  task automatic idle_inputs();
    reg_ren    = 1'b0;
    reg_wen    = 1'b0;
    reg_raddr  = '0;
    reg_waddr  = '0;
    reg_wdata  = '0;
    reg_wmask  = '0;
    sp_en      = 1'b0;
    sp_we      = 1'b0;
    sp_addr    = '0;
    sp_wdata   = '0;
    fifo_push  = '0;
    fifo_pop   = '0;
    fifo_wdata = '0;
    delay_d    = '0;
  endtask

  // --------------------------------------------------------------------------
  // One-read one-write RAM
  // --------------------------------------------------------------------------
  // Stimulus changes on the falling edge and results are checked on the
  // next falling edge, after the rising edge that took the request.
  task automatic test_ram_1r1w(input bit collide, input int unsigned ops);
    logic        [RegWidth-1:0] model      [RegDepth];
    logic        [RegWidth-1:0] expected;
    logic        [RegWidth-1:0] old_word;
    logic        [RegWidth-1:0] new_word;
    bit                         held_valid;
    bit                         collided;
    int unsigned                collisions;

    // fill every word with a full-mask write
    for (int unsigned a = 0; a < RegDepth; a++) begin
      @(negedge clk_i);
      reg_wen   = 1'b1;
      reg_waddr = RegAddrW'(a);
      reg_wdata = random_word();
      reg_wmask = '1;
      model[a]  = reg_wdata;
    end
    @(negedge clk_i);
    reg_wen    = 1'b0;
    held_valid = 1'b0;
    collisions = 0;

    for (int unsigned n = 0; n < ops; n++) begin
      reg_ren   = ($urandom_range(9) < 6);
      reg_wen   = ($urandom_range(9) < 6);
      reg_raddr = RegAddrW'($urandom_range(RegDepth - 1));
      reg_waddr = RegAddrW'($urandom_range(RegDepth - 1));
      reg_wdata = random_word();
      reg_wmask = random_mask();
      if (!collide && reg_ren && reg_wen && (reg_raddr == reg_waddr)) begin
        reg_waddr = RegAddrW'((32'(reg_raddr) + 1) % RegDepth);
      end
      if (collide && ($urandom_range(9) == 0)) begin
        reg_ren   = 1'b1;
        reg_wen   = 1'b1;
        reg_waddr = reg_raddr;
        reg_wmask = '1;
      end
      collided = reg_ren && reg_wen && (reg_raddr == reg_waddr);
      old_word = model[reg_raddr];
      new_word = (model[reg_waddr] & ~reg_wmask) | (reg_wdata & reg_wmask);

      @(negedge clk_i);
      if (reg_ren) begin
        expected   = old_word;
        held_valid = !collided;
      end
      if (collided) begin
        // the word read must not look like either defined answer
        collisions++;
        checks++;
        if (reg_rdata == old_word || reg_rdata == new_word) begin
          fail($sformatf("1r1w collision at %0d returned defined data", reg_raddr));
        end
      end else if (held_valid) begin
        checks++;
        if (reg_rdata !== expected) begin
          fail($sformatf("1r1w read %0d: got %h expected %h", reg_raddr, reg_rdata, expected));
        end
      end
      if (reg_wen) begin
        model[reg_waddr] = new_word;
      end
    end
    idle_inputs();
    if (collide && collisions == 0) begin
      fail("1r1w collision test made no collision");
    end
    $display("1r1w: %0d operations, %0d collisions", ops, collisions);
  endtask

  // --------------------------------------------------------------------------
  // Single-port RAM
  // --------------------------------------------------------------------------
  task automatic test_ram_1rw(input int unsigned ops);
    logic        [SpWidth-1:0] model      [int unsigned];
    logic        [SpWidth-1:0] expected;
    bit                        held_valid;
    int unsigned               reads;
    int unsigned               address;

    held_valid = 1'b0;
    reads      = 0;
    for (int unsigned n = 0; n < ops; n++) begin
      // hot addresses at both ends of each macro, then anywhere
      case ($urandom_range(
          2
      ))
        0: address = $urandom_range(7);
        1: address = SpDepth / 2 + $urandom_range(7) - 4;
        default: address = $urandom_range(SpDepth - 1);
      endcase
      sp_en    = ($urandom_range(9) < 7);
      sp_we    = $urandom_range(1);
      sp_addr  = SpAddrW'(address);
      sp_wdata = $urandom;

      @(negedge clk_i);
      if (sp_en && sp_we) begin
        model[address] = sp_wdata;
        held_valid     = 1'b0;
      end else if (sp_en) begin
        held_valid = model.exists(address);
        if (held_valid) begin
          expected = model[address];
        end
      end
      if (held_valid) begin
        checks++;
        reads += (sp_en ? 1 : 0);
        if (sp_rdata !== expected) begin
          fail($sformatf("1rw read %0d: got %h expected %h", sp_addr, sp_rdata, expected));
        end
      end
    end
    idle_inputs();
    if (reads < ops / 10) begin
      fail("1rw test compared too few reads");
    end
    $display("1rw: %0d operations, %0d checked reads", ops, reads);
  endtask

  // --------------------------------------------------------------------------
  // FIFOs against queues
  // --------------------------------------------------------------------------
  task automatic check_fifo(input int f, input logic [FifoWidth-1:0] model[$],
                            input int unsigned depth, input int unsigned level);
    checks++;
    if (level != model.size()) begin
      fail($sformatf("fifo %0d level %0d expected %0d", f, level, model.size()));
    end
    if (fifo_full[f] != (model.size() == depth) || fifo_empty[f] != (model.size() == 0)) begin
      fail($sformatf(
           "fifo %0d flags full %0b empty %0b at level %0d",
           f,
           fifo_full[f],
           fifo_empty[f],
           model.size()
           ));
    end
    if (model.size() != 0 && fifo_rdata[f] !== model[0]) begin
      fail($sformatf("fifo %0d head %h expected %h", f, fifo_rdata[f], model[0]));
    end
  endtask

  task automatic test_fifo(input int unsigned ops);
    logic [FifoWidth-1:0] model[2][$];
    int unsigned depth[2];
    int unsigned push_bias;
    int unsigned max_level;

    depth     = '{FifoDepth, SmallDepth};
    max_level = 0;
    for (int unsigned n = 0; n < ops; n++) begin
      // alternate filling and draining phases
      push_bias = ((n / 200) % 2 == 0) ? 7 : 3;
      if (n == ops / 2) begin
        // reset in mid-traffic empties both
        rst_ni = 1'b0;
        @(negedge clk_i);
        rst_ni = 1'b1;
        model[0].delete();
        model[1].delete();
        check_fifo(0, model[0], depth[0], 32'(fifo_level));
        check_fifo(1, model[1], depth[1], 32'(small_level));
      end
      for (int f = 0; f < 2; f++) begin
        fifo_push[f]  = ($urandom_range(9) < push_bias) && (model[f].size() < depth[f]);
        fifo_pop[f]   = ($urandom_range(9) >= push_bias) && (model[f].size() > 0);
        fifo_wdata[f] = {$urandom, $urandom};
      end
      @(negedge clk_i);
      for (int f = 0; f < 2; f++) begin
        if (fifo_pop[f]) begin
          void'(model[f].pop_front());
        end
        if (fifo_push[f]) begin
          model[f].push_back(fifo_wdata[f]);
        end
      end
      check_fifo(0, model[0], depth[0], 32'(fifo_level));
      check_fifo(1, model[1], depth[1], 32'(small_level));
      if (model[0].size() > max_level) begin
        max_level = model[0].size();
      end
    end
    idle_inputs();
    if (max_level != FifoDepth) begin
      fail("fifo never filled");
    end
    $display("fifo: %0d cycles", ops);
  endtask

  // --------------------------------------------------------------------------
  // Delay line and reset synchronizer
  // --------------------------------------------------------------------------
  task automatic test_misc(input int unsigned ops);
    logic        [DelayWidth-1:0] history    [DelayDepth];
    int unsigned                  high_edges;

    history     = '{default: '0};
    sync_rst_ni = 1'b0;
    high_edges  = 0;
    for (int unsigned n = 0; n < ops; n++) begin
      delay_d = DelayWidth'($urandom);

      // asynchronous reset of the synchronizer between edges
      if ($urandom_range(15) == 0) begin
        #2 sync_rst_ni = 1'b0;
        #1 checks++;
        if (sync_rst_no !== 1'b0) begin
          fail("reset synchronizer output did not assert at once");
        end
        high_edges = 0;
      end else if ($urandom_range(3) == 0) begin
        #2 sync_rst_ni = 1'b1;
      end

      @(posedge clk_i);
      high_edges = sync_rst_ni ? high_edges + 1 : 0;
      @(negedge clk_i);
      checks++;
      if (sync_rst_no !== (high_edges >= SyncStages)) begin
        fail($sformatf("reset synchronizer output %0b after %0d edges", sync_rst_no, high_edges));
      end

      for (int i = DelayDepth - 1; i > 0; i--) begin
        history[i] = history[i-1];
      end
      history[0] = delay_d;
      checks++;
      if (delay_q !== history[DelayDepth-1]) begin
        fail($sformatf("delay output %h expected %h", delay_q, history[DelayDepth-1]));
      end
    end
    idle_inputs();
    $display("misc: %0d cycles", ops);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  initial begin
    string       test;
    int unsigned seed;

    if (!$value$plusargs("TEST=%s", test)) begin
      test = "ram1r1w";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    checks      = 0;
    rst_ni      = 1'b0;
    sync_rst_ni = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk_i);
    rst_ni      = 1'b1;
    sync_rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    case (test)
      "ram1r1w": test_ram_1r1w(1'b0, 20_000);
      "collide": begin
        // deliberate collisions would trip the wrapper assertion
        $assertoff(0, tb_common.u_ram_1r1w.NoReadDuringWrite_A);
        test_ram_1r1w(1'b1, 5_000);
      end
      "ram1rw": test_ram_1rw(40_000);
      "fifo": test_fifo(20_000);
      "misc": test_misc(5_000);
      default: fail($sformatf("unknown test %s", test));
    endcase

    repeat (4) @(negedge clk_i);
    if (checks == 0) begin
      fail("no checks made");
    end
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
