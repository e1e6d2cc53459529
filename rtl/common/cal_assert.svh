// Assertion macros used by every module.
`ifndef CAL_ASSERT_SVH
`define CAL_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion, checked while out of reset
`define CAL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

// Signal known while a qualifier holds
`define CAL_ASSERT_KNOWN(name, sig, qual = 1'b1, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) ((qual) |-> !$isunknown(sig))) \
    else $error("%m: %s", `"name`");

// Valid held, payload stable, until ready
`define CAL_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready) |=> (valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

`define CAL_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Elaboration-time check
`define CAL_STATIC_ASSERT(cond, msg) \
  if (!(cond)) begin : static_check \
    $error(msg); \
  end

`else

`define CAL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define CAL_ASSERT_KNOWN(name, sig, qual = 1'b1, clk = clk_i, rst_n = rst_ni)
`define CAL_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define CAL_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define CAL_STATIC_ASSERT(cond, msg)

`endif

`endif
