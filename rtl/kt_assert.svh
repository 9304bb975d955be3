// ============================================================================
// kt_assert.svh : assertion and cover macros
// ============================================================================
`ifndef KT_ASSERT_SVH
`define KT_ASSERT_SVH

// Assertions are left out of synthesis and can be dropped with KT_NO_ASSERT.
`ifdef SYNTHESIS
  `define KT_NO_ASSERT
`endif

`ifndef KT_NO_ASSERT

  // Concurrent check on clk_i, disabled while rst_ni is low. The sampled
  // reset is tested too because rst_ni is released by a flop just after an
  // edge, and a simulator that reads its current value in disable iff would
  // otherwise compare $past values from before the reset at that edge.
  `define KT_ASSERT(name, prop) \
    name: assert property (@(posedge clk_i) disable iff (!rst_ni || !$sampled(rst_ni)) (prop)) \
      else $error("%m: %s failed", `"name`");

  // Same with an explicit clock and reset
  `define KT_ASSERT_CLK(name, prop, clk, rst_n) \
    name: assert property (@(posedge clk) disable iff (!(rst_n) || !$sampled(rst_n)) (prop)) \
      else $error("%m: %s failed", `"name`");

  // Concurrent check on clk_i in every cycle, reset included, for rules
  // that state what the block does while rst_ni is low
  `define KT_ASSERT_ALWAYS(name, prop) \
    name: assert property (@(posedge clk_i) (prop)) \
      else $error("%m: %s failed", `"name`");

  // Same with an explicit clock, in every cycle, reset included
  `define KT_ASSERT_ALWAYS_CLK(name, prop, clk) \
    name: assert property (@(posedge clk) (prop)) \
      else $error("%m: %s failed", `"name`");

  // No X or Z on a signal while out of reset
  `define KT_ASSERT_KNOWN(name, sig) \
    name: assert property (@(posedge clk_i) disable iff (!rst_ni || !$sampled(rst_ni)) !$isunknown(sig)) \
      else $error("%m: %s has an unknown bit", `"name`");

  // Same with an explicit clock and reset
  `define KT_ASSERT_KNOWN_CLK(name, sig, clk, rst_n) \
    name: assert property (@(posedge clk) disable iff (!(rst_n) || !$sampled(rst_n)) !$isunknown(sig)) \
      else $error("%m: %s has an unknown bit", `"name`");

  // Signal stays stable while a condition holds
  `define KT_ASSERT_STABLE(name, cond, sig) \
    name: assert property (@(posedge clk_i) disable iff (!rst_ni || !$sampled(rst_ni)) \
      ((cond) && $past(cond)) |-> $stable(sig)) \
      else $error("%m: %s changed", `"name`");

  // Cover point
  `define KT_COVER(name, prop) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni || !$sampled(rst_ni)) (prop));

  // Cover point with an explicit clock and reset
  `define KT_COVER_CLK(name, prop, clk, rst_n) \
    name: cover property (@(posedge clk) disable iff (!(rst_n) || !$sampled(rst_n)) (prop));

`else

  `define KT_ASSERT(name, prop)
  `define KT_ASSERT_CLK(name, prop, clk, rst_n)
  `define KT_ASSERT_ALWAYS(name, prop)
  `define KT_ASSERT_ALWAYS_CLK(name, prop, clk)
  `define KT_ASSERT_KNOWN(name, sig)
  `define KT_ASSERT_KNOWN_CLK(name, sig, clk, rst_n)
  `define KT_ASSERT_STABLE(name, cond, sig)
  `define KT_COVER(name, prop)
  `define KT_COVER_CLK(name, prop, clk, rst_n)

`endif

`endif
