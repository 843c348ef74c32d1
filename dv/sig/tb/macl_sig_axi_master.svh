// ============================================================================
// macl_sig_axi_master.svh
// AXI4-Lite master with random channel delays
// ============================================================================

// AXI4-Lite master with random channel delays and AW/W order
class macl_sig_axi_master;
  virtual macl_sig_tb_if vif;
  macl_sig_rng           rng;
  int unsigned           max_delay    = 3;
  int unsigned           zero_percent = 60;
  int unsigned           timeout      = 5000;
  int                    errors;
  longint                aw_edge;
  longint                w_edge;
  longint                b_edge;
  longint                ar_edge;
  longint                r_edge;
  longint                accesses;

  function new(virtual macl_sig_tb_if vif, macl_sig_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("[%0t] AXI ERROR: %s", $time, msg);
  endfunction

  function int unsigned delay();
    if (max_delay == 0 || rng.chance(zero_percent)) return 0;
    return rng.below(max_delay + 1);
  endfunction

  function void drive_idle();
    vif.s_axi_awvalid_i <= 1'b0;
    vif.s_axi_wvalid_i  <= 1'b0;
    vif.s_axi_bready_i  <= 1'b0;
    vif.s_axi_arvalid_i <= 1'b0;
    vif.s_axi_rready_i  <= 1'b0;
  endfunction

  // Waits for the handshake of one channel and returns its edge. B and R
  // also return the response and data sampled in the handshake cycle.
  task automatic handshake(string channel, bit [11:0] addr, output longint at,
                           output bit [31:0] data, output bit [1:0] resp);
    int unsigned waited;
    bit          hs;

    waited = 0;
    data   = 'x;
    resp   = 2'b11;
    forever begin
      @(negedge vif.clk_i);
      case (channel)
        "AW": hs = vif.s_axi_awready_o === 1'b1;
        "W":  hs = vif.s_axi_wready_o === 1'b1;
        "AR": hs = vif.s_axi_arready_o === 1'b1;
        "B": begin
          hs   = vif.s_axi_bvalid_o === 1'b1;
          resp = vif.s_axi_bresp_o;
        end
        default: begin
          hs   = vif.s_axi_rvalid_o === 1'b1;
          data = vif.s_axi_rdata_o;
          resp = vif.s_axi_rresp_o;
        end
      endcase
      at = longint'(vif.cycle) + 1;
      @(posedge vif.clk_i);
      if (hs) break;
      if (++waited > timeout) begin
        error($sformatf(
              "%s %s at %h",
              channel,
              (channel == "B" || channel == "R") ? "timeout" : "handshake timeout",
              addr
              ));
        break;
      end
    end
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                       input bit no_delay = 0);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned b_delay;
    bit [31:0] unused_data;

    aw_delay = no_delay ? 0 : delay();
    w_delay  = no_delay ? 0 : delay();
    b_delay  = no_delay ? 0 : delay();
    accesses++;

    fork
      begin
        bit [31:0] aw_data;
        bit [ 1:0] aw_resp;

        repeat (aw_delay) @(posedge vif.clk_i);
        vif.s_axi_awvalid_i <= 1'b1;
        vif.s_axi_awaddr_i  <= addr;
        vif.s_axi_awprot_i  <= 3'(rng.next32());
        handshake("AW", addr, aw_edge, aw_data, aw_resp);
        vif.s_axi_awvalid_i <= 1'b0;
        vif.s_axi_awaddr_i  <= 12'(rng.next32());
      end
      begin
        bit [31:0] w_data;
        bit [ 1:0] w_resp;

        repeat (w_delay) @(posedge vif.clk_i);
        vif.s_axi_wvalid_i <= 1'b1;
        vif.s_axi_wdata_i  <= data;
        vif.s_axi_wstrb_i  <= strb;
        handshake("W", addr, w_edge, w_data, w_resp);
        vif.s_axi_wvalid_i <= 1'b0;
        vif.s_axi_wdata_i  <= rng.next32();
        vif.s_axi_wstrb_i  <= 4'(rng.next32());
      end
    join

    repeat (b_delay) @(posedge vif.clk_i);
    vif.s_axi_bready_i <= 1'b1;
    handshake("B", addr, b_edge, unused_data, resp);
    vif.s_axi_bready_i <= 1'b0;
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                      input bit no_delay = 0);
    bit [31:0] unused_data;
    bit [ 1:0] unused_resp;

    accesses++;
    repeat (no_delay ? 0 : delay()) @(posedge vif.clk_i);
    vif.s_axi_arvalid_i <= 1'b1;
    vif.s_axi_araddr_i  <= addr;
    vif.s_axi_arprot_i  <= 3'(rng.next32());
    handshake("AR", addr, ar_edge, unused_data, unused_resp);
    vif.s_axi_arvalid_i <= 1'b0;
    vif.s_axi_araddr_i  <= 12'(rng.next32());

    repeat (no_delay ? 0 : delay()) @(posedge vif.clk_i);
    vif.s_axi_rready_i <= 1'b1;
    handshake("R", addr, r_edge, data, resp);
    vif.s_axi_rready_i <= 1'b0;
  endtask
endclass
