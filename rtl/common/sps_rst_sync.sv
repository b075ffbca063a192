// =============================================================================
// sps_rst_sync.sv : reset synchronizer wrapper
// =============================================================================

module sps_rst_sync #(
  parameter int unsigned STAGES = 3
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

`include "sps_assert.svh"

  logic [STAGES-1:0] sync_q;

  // Asserted at once, released after STAGES clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ARM_IN_RESET(armed_q)

  `SPS_ASSERT(a_rst_follows_input, !rst_ni |-> !rst_no, clk_i, armed_q)

  for (genvar edge_index = 1; edge_index <= STAGES; edge_index++) begin : g_release
    `SPS_ASSERT(a_rst_release_edge, $rose(rst_no) |-> $past(rst_ni, edge_index), clk_i, armed_q)
  end

  `SPS_ASSERT_KNOWN(a_rst_known, rst_no, clk_i, armed_q)
  `SPS_COVER(c_rst_release, $rose(rst_no), clk_i, armed_q)

endmodule
