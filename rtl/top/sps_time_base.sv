// =============================================================================
// sps_time_base.sv : 64-bit internal time from system time
// =============================================================================

module sps_time_base
  import sps_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [TIME_W-1:0] sys_time_i,
  output logic [TIME_W-1:0] now_o
);

`include "sps_assert.svh"

  // The integer part of the system time is 48 bits. A wrap count kept above
  // it makes stored times monotonic for the life of the block.
  localparam int unsigned INT_W  = TIME_W - 16;
  localparam int unsigned WRAP_W = TIME_W - INT_W;

  logic [INT_W-1:0]  int_q;
  logic [WRAP_W-1:0] wrap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_q  <= '0;
      wrap_q <= '0;
    end else begin
      int_q <= sys_time_i[TIME_W-1:16];
      if (int_q[INT_W-1] && !sys_time_i[TIME_W-1]) begin
        wrap_q <= wrap_q + 1'b1;
      end
    end
  end

  assign now_o = {wrap_q, int_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The system time must not decrease, apart from the wrap of its integer part
  `SPS_ASSERT(a_sys_time_order,
              $past(rst_ni) |-> (sys_time_i[TIME_W-1:16] >= $past(sys_time_i[TIME_W-1:16])) ||
                                ($past(sys_time_i[TIME_W-1]) && !sys_time_i[TIME_W-1]))

  `SPS_ASSERT(a_now_first_cycle, !$past(rst_ni) |-> now_o == '0)
  `SPS_ASSERT(a_now_monotonic, now_o >= $past(now_o))
  `SPS_ASSERT(a_now_wrap, (now_o[INT_W-1:0] < $past(now_o[INT_W-1:0])) |->
                          now_o[TIME_W-1:INT_W] == $past(now_o[TIME_W-1:INT_W]) + 1'b1)
  `SPS_ASSERT_KNOWN(a_now_known, now_o)
  `SPS_COVER(c_now_wrap, now_o[TIME_W-1:INT_W] != $past(now_o[TIME_W-1:INT_W]))

endmodule
