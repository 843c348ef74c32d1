// ============================================================================
// macl_assert.svh
// Assertion macros used by every module
// ============================================================================

`ifndef MACL_ASSERT_SVH
`define MACL_ASSERT_SVH

// Assertions are compiled out for synthesis and for Yosys elaboration.
`ifndef SYNTHESIS
`ifndef MACL_NO_ASSERT
`define MACL_ASSERTIONS_ON
`endif
`endif

`ifdef MACL_ASSERTIONS_ON

// Concurrent property on clk_i, disabled in reset
`define MACL_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

// Concurrent property with explicit clock and reset
`define MACL_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// Signal has no X or Z outside reset
`define MACL_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s", `"name`");

// Valid held until ready, payload stable meanwhile
`define MACL_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name``_hold: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready) |=> (valid))) else $error("%m: %s", `"name`"); \
  name``_stable: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready) |=> $stable(payload))) else $error("%m: %s", `"name`");

// Cover point
`define MACL_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define MACL_ASSERT(name, prop)
`define MACL_ASSERT_CLK(name, prop, clk, rst_n)
`define MACL_ASSERT_KNOWN(name, sig)
`define MACL_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define MACL_COVER(name, prop)

`endif

// Elaboration-time parameter check, kept in every build
`define MACL_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: %s", `"name`"); \
  end

`endif
