// =============================================================================
// sps_sync.sv : synchronizer wrapper for asynchronous single-bit inputs
// =============================================================================

module sps_sync #(
    parameter int unsigned             STAGES      = 2,
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  `include "sps_assert.svh"

  // Each bit is synchronized alone, so a bus must be Gray coded or
  // qualified by a synchronized strobe before it passes here.
  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (STAGES < 2) begin : g_stages_check
    $error("sps_sync: STAGES must be at least 2");
  end

  `SPS_ARM_IN_RESET(armed_q)

  `SPS_ASSERT(a_sync_reset_value, !rst_ni |-> (q_o == RESET_VALUE), clk_i, armed_q)

  `SPS_ASSERT(a_sync_delay, $past(rst_ni, STAGES) |-> (q_o == $past(d_i, STAGES)))

  `SPS_ASSERT_KNOWN(a_sync_known, q_o)

  `SPS_COVER(c_sync_rise, $rose(q_o[0]))

endmodule
