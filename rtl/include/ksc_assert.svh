// Assertion macros

`ifndef KSC_ASSERT_SVH
`define KSC_ASSERT_SVH

`ifndef SYNTHESIS
`define KSC_ASSERTIONS_ON
`endif

`ifdef KSC_ASSERTIONS_ON

// Check a property on every clock outside reset
`define KSC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Check a condition holds whenever an enable is high
`define KSC_ASSERT_IF(name, cond, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) ((cond) |-> (prop))) \
    else $error("%m: assertion %s failed", `"name`");

// Check a signal is never unknown outside reset
`define KSC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("%m: assertion %s failed", `"name`");

// Check a valid/ready source holds valid and payload until accepted
`define KSC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready) |=> (valid) && $stable(payload))) \
    else $error("%m: assertion %s failed", `"name`");

// Check a condition at every clock, including reset
`define KSC_ASSERT_ALWAYS(name, prop, clk = clk_i) \
  name: assert property (@(posedge clk) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Record a cover point
`define KSC_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define KSC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define KSC_ASSERT_IF(name, cond, prop, clk = clk_i, rst_n = rst_ni)
`define KSC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define KSC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define KSC_ASSERT_ALWAYS(name, prop, clk = clk_i)
`define KSC_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
