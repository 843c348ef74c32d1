// ============================================================================
// macl_sig_csr_axi.sv
// Register port request slots, service order and responses
// ============================================================================

`include "macl_assert.svh"

module macl_sig_csr_axi
  import macl_sig_pkg::*;
  import macl_sig_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [AXI_PROT_W-1:0] s_axi_awprot_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [AXI_RESP_W-1:0] s_axi_bresp_o,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [AXI_PROT_W-1:0] s_axi_arprot_i,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [AXI_RESP_W-1:0] s_axi_rresp_o,

    // Request in service
    output logic                  exec_write_o,
    output logic                  exec_read_o,
    output logic [AXI_ADDR_W-1:0] addr_o,
    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,

    // Outcome
    input logic                  write_ok_i,
    input logic                  read_ok_i,
    input logic [AXI_DATA_W-1:0] read_value_i,
    input logic                  table_start_i,
    input logic                  table_wait_i,
    input logic                  table_done_i
);

  // --------------------------------------------------------------------------
  // Request slots
  // --------------------------------------------------------------------------
  // Each channel holds one request from its handshake until its response is
  // taken, so ready is the free slot once the port is open. The port opens
  // one cycle after reset ends, because ready gated by the reset net itself
  // would put that net, with its load of every flop, in a data path.
  logic                  port_open_q;
  logic                  aw_held_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic                  w_held_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic                  ar_held_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;

  logic                  aw_fire;
  logic                  w_fire;
  logic                  ar_fire;
  logic                  b_fire;
  logic                  r_fire;

  assign s_axi_awready_o = port_open_q && !aw_held_q;
  assign s_axi_wready_o  = port_open_q && !w_held_q;
  assign s_axi_arready_o = port_open_q && !ar_held_q;

  assign aw_fire         = s_axi_awvalid_i && s_axi_awready_o;
  assign w_fire          = s_axi_wvalid_i && s_axi_wready_o;
  assign ar_fire         = s_axi_arvalid_i && s_axi_arready_o;
  assign b_fire          = s_axi_bvalid_o && s_axi_bready_i;
  assign r_fire          = s_axi_rvalid_o && s_axi_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= 1'b0;
      aw_held_q   <= 1'b0;
      w_held_q    <= 1'b0;
      ar_held_q   <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
      aw_held_q <= (aw_held_q && !b_fire) || aw_fire;
      w_held_q <= (w_held_q && !b_fire) || w_fire;
      ar_held_q <= (ar_held_q && !r_fire) || ar_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      ar_addr_q <= '0;
    end else begin
      if (aw_fire) begin
        aw_addr_q <= s_axi_awaddr_i;
      end
      if (w_fire) begin
        w_data_q <= s_axi_wdata_i;
        w_strb_q <= s_axi_wstrb_i;
      end
      if (ar_fire) begin
        ar_addr_q <= s_axi_araddr_i;
      end
    end
  end

  // awprot and arprot carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axi_awprot_i, s_axi_arprot_i};

  // --------------------------------------------------------------------------
  // Service order
  // --------------------------------------------------------------------------
  // One request is served at a time. A complete write goes ahead of a
  // waiting read.
  logic bvalid_q;
  logic rvalid_q;
  logic serve_idle;
  logic exec_write;
  logic exec_read;

  assign serve_idle   = !table_wait_i && !bvalid_q && !rvalid_q;
  assign exec_write   = serve_idle && aw_held_q && w_held_q;
  assign exec_read    = serve_idle && ar_held_q && !(aw_held_q && w_held_q);

  assign exec_write_o = exec_write;
  assign exec_read_o  = exec_read;
  assign addr_o       = exec_write ? aw_addr_q : ar_addr_q;
  assign wdata_o      = w_data_q;
  assign wstrb_o      = w_strb_q;

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  // A table command answers when the table port is done with it
  macl_sig_resp_e                  bresp_q;
  logic           [AXI_DATA_W-1:0] rdata_q;
  macl_sig_resp_e                  rresp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= SIG_RESP_OKAY;
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      rresp_q  <= SIG_RESP_OKAY;
    end else begin
      if (b_fire) begin
        bvalid_q <= 1'b0;
      end else if ((exec_write && !table_start_i) || table_done_i) begin
        bvalid_q <= 1'b1;
        bresp_q  <= (exec_write && !write_ok_i) ? SIG_RESP_SLVERR : SIG_RESP_OKAY;
      end
      if (r_fire) begin
        rvalid_q <= 1'b0;
      end else if (exec_read) begin
        rvalid_q <= 1'b1;
        rdata_q  <= read_ok_i ? read_value_i : '0;
        rresp_q  <= read_ok_i ? SIG_RESP_OKAY : SIG_RESP_SLVERR;
      end
    end
  end

  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bresp_o  = bresp_q;
  assign s_axi_rvalid_o = rvalid_q;
  assign s_axi_rdata_o  = rdata_q;
  assign s_axi_rresp_o  = rresp_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(AwReadyKnown_A, s_axi_awready_o)
  `MACL_ASSERT_KNOWN(WReadyKnown_A, s_axi_wready_o)
  `MACL_ASSERT_KNOWN(BValidKnown_A, s_axi_bvalid_o)
  `MACL_ASSERT_KNOWN(ArReadyKnown_A, s_axi_arready_o)
  `MACL_ASSERT_KNOWN(RValidKnown_A, s_axi_rvalid_o)

  `MACL_ASSERT_HANDSHAKE(AwChannel_A, s_axi_awvalid_i, s_axi_awready_o, s_axi_awaddr_i)
  `MACL_ASSERT_HANDSHAKE(WChannel_A, s_axi_wvalid_i, s_axi_wready_o, {s_axi_wdata_i, s_axi_wstrb_i})
  `MACL_ASSERT_HANDSHAKE(ArChannel_A, s_axi_arvalid_i, s_axi_arready_o, s_axi_araddr_i)
  `MACL_ASSERT_HANDSHAKE(BChannel_A, s_axi_bvalid_o, s_axi_bready_i, s_axi_bresp_o)
  `MACL_ASSERT_HANDSHAKE(RChannel_A, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rdata_o, s_axi_rresp_o})

  `MACL_ASSERT(OneResponse_A, !(s_axi_bvalid_o && s_axi_rvalid_o))
  `MACL_ASSERT(OneServed_A, !(exec_write && exec_read))

`ifdef MACL_ASSERTIONS_ON
  // Outstanding requests counted from the port handshakes alone
  localparam int unsigned OpenW = 2;

  logic [OpenW-1:0] aw_open_q;
  logic [OpenW-1:0] w_open_q;
  logic [OpenW-1:0] ar_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + OpenW'(aw_fire) - OpenW'(b_fire);
      w_open_q  <= w_open_q + OpenW'(w_fire) - OpenW'(b_fire);
      ar_open_q <= ar_open_q + OpenW'(ar_fire) - OpenW'(r_fire);
    end
  end

  `MACL_ASSERT(BOnRequest_A, s_axi_bvalid_o |-> aw_open_q == 1 && w_open_q == 1)
  `MACL_ASSERT(ROnRequest_A, s_axi_rvalid_o |-> ar_open_q == 1)
  `MACL_ASSERT(WriteOpenBound_A, aw_open_q <= 1 && w_open_q <= 1)
  `MACL_ASSERT(ReadOpenBound_A, ar_open_q <= 1)
`endif

  `MACL_COVER(WriteBeforeWaitingRead_C, exec_write && ar_held_q)
  `MACL_COVER(AwBeforeW_C, aw_fire && !w_fire && !w_held_q)
  `MACL_COVER(WBeforeAw_C, w_fire && !aw_fire && !aw_held_q)

endmodule
