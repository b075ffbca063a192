// =============================================================================
// sps_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef SPS_ASSERT_SVH
`define SPS_ASSERT_SVH

// Assertions are compiled out for synthesis and for tools that define
// SPS_NO_ASSERT. Every property is disabled while the unit is in reset.
`ifndef SYNTHESIS
`ifndef SPS_NO_ASSERT
`define SPS_ASSERTIONS_ON
`endif
`endif

`ifdef SPS_ASSERTIONS_ON

`define SPS_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %s failed", `"name`");

`define SPS_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("assertion %s failed", `"name`");

// Valid held and payload stable until ready
`define SPS_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold : assert property (@(posedge clk) disable iff (!rst_n) \
    (valid && !ready) |=> (valid && $stable(payload))) \
    else $error("assertion %s failed", `"name`");

`define SPS_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Enable for checks that also hold in reset. It rises at the second clock
// edge seen in reset, because the state sampled before that is from power-up.
// Both flags are of type bit, so they start at zero without a reset.
`define SPS_ARM_IN_RESET(armed, clk = clk_i, rst_n = rst_ni) \
  bit armed``_seen; \
  bit armed; \
  always @(posedge clk) begin \
    if (!(rst_n)) begin \
      armed``_seen <= 1'b1; \
    end \
    armed <= armed``_seen; \
  end

`else

`define SPS_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SPS_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SPS_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define SPS_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define SPS_ARM_IN_RESET(armed, clk = clk_i, rst_n = rst_ni)

`endif

`endif
