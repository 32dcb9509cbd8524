// Assertion macros, compiled out for synthesis
`ifndef ILO_ASSERT_SVH
`define ILO_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent property on the module's own clk_i, disabled in reset
`define ILO_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal is never X or Z out of reset
`define ILO_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"sig`");

// Valid holds and payload is stable until ready
`define ILO_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready) |=> (valid) && $stable(payload))) \
    else $error("%m: handshake %s dropped or changed", `"name`");

// At most one bit set
`define ILO_ASSERT_ONEHOT0(name, vec) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(vec))) \
    else $error("%m: %s has more than one bit set", `"vec`");

`define ILO_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define ILO_ASSERT(name, prop)
`define ILO_ASSERT_KNOWN(name, sig)
`define ILO_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define ILO_ASSERT_ONEHOT0(name, vec)
`define ILO_COVER(name, prop)

`endif

`endif
