// =============================================================================
// sps_ptp_events.sv : external event timestamps and records
// =============================================================================

module sps_ptp_events
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ptp_ext_cfg_t                  cfg_i,
    input logic         [EXT_INPUTS-1:0] event_i,
    input ptp_tod_t                      tod_i,

    output logic        [EXT_INPUTS-1:0] record_valid_o,
    output ptp_record_t [EXT_INPUTS-1:0] record_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================

  // ns and 16 fraction bits below the second, and their difference with a
  // correction, which stays within one second either way
  localparam int unsigned FINE_W = NS_W + TS_FRAC_W;
  localparam int unsigned DIFF_W = FINE_W + 2;
  localparam logic [DIFF_W-1:0] SECOND_FINE = DIFF_W'(64'(NS_PER_SEC) << TS_FRAC_W);
  localparam int unsigned SEQ_W = 16;

  // ===========================================================================
  // Inputs
  // ===========================================================================

  logic [EXT_INPUTS-1:0] hit_q;

  for (genvar input_index = 0; input_index < EXT_INPUTS; input_index++) begin : g_input

    // Edge and ToD of its cycle. A line that is high out of reset makes no
    // event until it has been low.
    logic              level_q;
    logic              edge_seen;
    logic [ SEC_W-1:0] sec_q;
    logic [FINE_W-1:0] fine_q;
    logic [ LAT_W-1:0] correction_q;
    logic [ SEQ_W-1:0] seq_q;
    logic [ SEQ_W-1:0] count_q;

    assign edge_seen = event_i[input_index] && !level_q && cfg_i.enable[input_index];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q            <= 1'b1;
        hit_q[input_index] <= 1'b0;
        sec_q              <= '0;
        fine_q             <= '0;
        correction_q       <= '0;
        seq_q              <= '0;
        count_q            <= '0;
      end else begin
        level_q <= event_i[input_index];
        hit_q[input_index] <= edge_seen;
        if (edge_seen) begin
          sec_q        <= tod_i.sec;
          fine_q       <= {tod_i.ns, tod_i.frac[FRAC_W-1-:TS_FRAC_W]};
          correction_q <= cfg_i.correction[input_index];
          seq_q        <= count_q;
          count_q      <= count_q + SEQ_W'(1);
        end
      end
    end

    // Correction taken off, with one carry or borrow of a second
    logic    [DIFF_W-1:0] diff;
    logic    [FINE_W-1:0] diff_up;
    logic    [DIFF_W-1:0] diff_down;
    logic                 below;
    logic                 over;
    ptp_ts_t              stamp;

    always_comb begin
      diff      = DIFF_W'(fine_q) - DIFF_W'($signed(correction_q));
      diff_up   = FINE_W'(diff + SECOND_FINE);
      diff_down = diff - SECOND_FINE;
      below     = diff[DIFF_W-1];
      over      = !diff_down[DIFF_W-1];
      if (below) begin
        stamp.sec              = sec_q - SEC_W'(1);
        {stamp.ns, stamp.frac} = diff_up;
      end else if (over) begin
        stamp.sec              = sec_q + SEC_W'(1);
        {stamp.ns, stamp.frac} = FINE_W'(diff_down);
      end else begin
        stamp.sec              = sec_q;
        {stamp.ns, stamp.frac} = FINE_W'(diff);
      end
    end

    // Record
    logic        record_valid_q;
    ptp_record_t record_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_valid_q <= 1'b0;
        record_q       <= '0;
      end else begin
        record_valid_q <= hit_q[input_index];
        if (hit_q[input_index]) begin
          record_q.source      <= SRC_EXT;
          record_q.index       <= PORT_W'(input_index);
          record_q.msg_type    <= '0;
          record_q.domain      <= '0;
          record_q.seq_id      <= seq_q;
          record_q.source_port <= '0;
          record_q.stamp       <= stamp;
        end
      end
    end

    assign record_valid_o[input_index] = record_valid_q;
    assign record_o[input_index]       = record_q;

    // =========================================================================
    // Assertions
    // =========================================================================

    `SPS_ASSERT(a_stamp_ns_below_second, hit_q[input_index] |-> stamp.ns < NS_PER_SEC)
    `SPS_COVER(c_stamp_borrow, hit_q[input_index] && below)
    `SPS_COVER(c_stamp_carry, hit_q[input_index] && over)

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Kept outside the generate loop, where the simulator shares one sampled
  // copy of $past between the loop's iterations
  `SPS_ASSERT(a_record_follows_edge, $past(rst_ni) |-> (record_valid_o == $past(hit_q)))

endmodule
