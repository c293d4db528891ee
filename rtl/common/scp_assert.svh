// Assertion macros

`ifndef SCP_ASSERT_SVH
`define SCP_ASSERT_SVH

`ifndef SYNTHESIS
`define SCP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");
`define SCP_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop));
`define SCP_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`define SCP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("%m: %s", `"name`");
// A valid that is not taken must hold and keep its payload
`define SCP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready) |=> (valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");
`else
`define SCP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SCP_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define SCP_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define SCP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SCP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`endif

`endif
