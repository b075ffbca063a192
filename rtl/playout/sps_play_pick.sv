// =============================================================================
// sps_play_pick.sv : two-stage round-robin pick of one flow
// =============================================================================

module sps_play_pick
  import sps_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_FLOWS-1:0] request_i,

    // The pick is always a flow whose request is set in this cycle
    output logic              pick_valid_o,
    output logic [FLOW_W-1:0] pick_flow_o,
    input  logic              pick_take_i
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANE_W = 16;
  localparam int unsigned LANES = NUM_FLOWS / LANE_W;
  localparam int unsigned INDEX_W = $clog2(LANE_W);
  localparam int unsigned LANE_IW = $clog2(LANES);

  function automatic logic [INDEX_W-1:0] first_in_lane(input logic [LANE_W-1:0] bits);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = LANE_W - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = INDEX_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [LANE_IW-1:0] first_lane(input logic [LANES-1:0] bits);
    logic [LANE_IW-1:0] index;
    index = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = LANE_IW'(i);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Stage A: per-lane first request, above the last pick and overall
  // ===========================================================================

  logic                 held_q;
  logic [   FLOW_W-1:0] held_flow_q;
  logic [   FLOW_W-1:0] last_q;
  logic [NUM_FLOWS-1:0] candidate;
  logic [NUM_FLOWS-1:0] above;
  logic [    LANES-1:0] any_above_q;
  logic [    LANES-1:0] any_all_q;
  logic [  INDEX_W-1:0] index_above_q[LANES];
  logic [  INDEX_W-1:0] index_all_q  [LANES];

  // The held pick is masked so that stage B does not pick it twice
  always_comb begin
    candidate = request_i;
    if (held_q) begin
      candidate[held_flow_q] = 1'b0;
    end
    for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
      above[f] = candidate[f] && (FLOW_W'(f) > last_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_above_q <= '0;
      any_all_q   <= '0;
      for (int unsigned l = 0; l < LANES; l++) begin
        index_above_q[l] <= '0;
        index_all_q[l]   <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        any_above_q[l]   <= above[l*LANE_W+:LANE_W] != '0;
        any_all_q[l]     <= candidate[l*LANE_W+:LANE_W] != '0;
        index_above_q[l] <= first_in_lane(above[l*LANE_W+:LANE_W]);
        index_all_q[l]   <= first_in_lane(candidate[l*LANE_W+:LANE_W]);
      end
    end
  end

  // ===========================================================================
  // Stage B: held pick
  // ===========================================================================

  logic               reload;
  logic               next_valid;
  logic [ FLOW_W-1:0] next_flow;
  logic [LANE_IW-1:0] lane_above;
  logic [LANE_IW-1:0] lane_all;

  assign lane_above = first_lane(any_above_q);
  assign lane_all = first_lane(any_all_q);
  assign next_valid = any_all_q != '0;
  assign next_flow  = (any_above_q != '0) ? {lane_above, index_above_q[lane_above]}
                                          : {lane_all, index_all_q[lane_all]};

  // A held pick whose request has gone is replaced
  assign pick_valid_o = held_q && request_i[held_flow_q];
  assign pick_flow_o = held_flow_q;
  assign reload = !pick_valid_o || pick_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_flow_q <= '0;
      last_q      <= '0;
    end else begin
      if (reload) begin
        held_q      <= next_valid;
        held_flow_q <= next_flow;
      end
      if (pick_take_i) begin
        last_q <= held_flow_q;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_pick_take_valid, pick_take_i |-> pick_valid_o)
  `SPS_ASSERT_KNOWN(a_pick_valid_known, pick_valid_o)

endmodule
