// Kerry-ACL assertion macros

`ifndef KAC_ASSERT_SVH
`define KAC_ASSERT_SVH

// Concurrent assertions are compiled for simulation only
`ifndef SYNTHESIS
`define KAC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s failed", `"name`");

`define KAC_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s violated", `"name`");

`define KAC_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Valid held and payload stable until the handshake
`define KAC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!rst_n) \
    (valid) && !(ready) |=> (valid) && $stable(payload)) \
    else $error("%m: %s dropped or changed before ready", `"name`");

`define KAC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

// Parameter checks at elaboration
`define KAC_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: %s failed", `"name`"); \
  end
`else
`define KAC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define KAC_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define KAC_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define KAC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define KAC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define KAC_STATIC_ASSERT(name, cond)
`endif

`endif
