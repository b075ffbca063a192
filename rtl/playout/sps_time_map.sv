// =============================================================================
// sps_time_map.sv : RTP timestamp to deadline mapping per flow
// =============================================================================

module sps_time_map
  import sps_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = 1,
    parameter int unsigned DEPTH     = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic [       31:0] map_limit_i,
    input logic               param_valid_i,
    input logic [ FLOW_W-1:0] param_flow_i,
    input logic [ TICK_W-1:0] param_tick_i,
    input logic [DELAY_W-1:0] param_delay_i,

    // Events in order
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [   FLOW_W-1:0] in_flow_i,
    input  logic                 in_map_i,
    input  logic                 in_anchor_i,
    input  logic                 in_clear_i,
    input  logic [     TS_W-1:0] in_timestamp_i,
    input  logic [   TIME_W-1:0] in_arrival_i,
    input  logic [PAYLOAD_W-1:0] in_payload_i,

    // Events with their deadlines
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [   FLOW_W-1:0] out_flow_o,
    output logic [   TIME_W-1:0] out_deadline_o,
    output logic                 out_jump_o,
    output logic [PAYLOAD_W-1:0] out_payload_o,

    output logic init_done_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned FRAC_W = TICK_FRAC_W;
  localparam int unsigned MAG_W = 25;
  localparam int unsigned MAG_LO_W = 13;
  localparam int unsigned MAG_HI_W = MAG_W - MAG_LO_W;
  localparam int unsigned CHUNK_W = 14;
  localparam int unsigned CHUNKS = TICK_W / CHUNK_W;
  localparam int unsigned PARTS = 2 * CHUNKS;
  localparam int unsigned DIFF_W = 44;
  localparam int unsigned Q_W = 86;
  localparam int unsigned Q_LO_W = Q_W / 2;
  localparam int unsigned QN_W = 74;
  localparam int unsigned ERROR_W = 73;
  localparam int unsigned SUM_W = 76;
  localparam int unsigned SUM_LO_W = SUM_W / 2;
  localparam int unsigned HALF_W = TIME_W / 2;

  // Stage 1 selects the reference, stage 8 and 9 form the loop that carries
  // the mapping error from packet to packet, stage 10 writes the anchor and
  // stage 11 pushes the result.
  localparam int unsigned LAST = 11;
  localparam int unsigned LOOP_IN = 8;
  localparam int unsigned LOOP_OUT = 10;
  localparam int unsigned WRITE = 10;
  localparam int unsigned FAR = LOOP_IN + WRITE;
  localparam int unsigned DISTANCE_W = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(LAST + 1);
  localparam int unsigned OUT_W = FLOW_W + TIME_W + 1 + PAYLOAD_W;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic                    valid;
    logic [FLOW_W-1:0] flow;
    logic                    map;
    logic                    clear;
    logic                    anchor;
    logic [TS_W-1:0]         timestamp;
    logic [TIME_W-1:0]       arrival;
    logic [PAYLOAD_W-1:0]    payload;
  } event_t;

  // The flow keeps its anchor timestamp and the last packet's timestamp,
  // arrival and mapping error (mapped minus arrival). The mapped time of the
  // next packet follows from the last packet exactly, so the anchor time
  // itself is never stored.
  typedef struct packed {
    logic               valid;
    logic [TS_W-1:0]    anchor_ts;
    logic [TS_W-1:0]    last_ts;
    logic [TIME_W-1:0]  last_arrival;
    logic [ERROR_W-1:0] last_error;
  } anchor_t;

  typedef struct packed {
    logic [TICK_W-1:0]  tick;
    logic [DELAY_W-1:0] delay;
  } timing_t;

  typedef struct packed {
    logic               valid;
    logic [TS_W-1:0]    anchor_ts;
    logic [ERROR_W-1:0] error;
  } loop_t;

  function automatic logic [Q_W-1:0] csa_sum(input logic [Q_W-1:0] a, input logic [Q_W-1:0] b,
                                             input logic [Q_W-1:0] c);
    return a ^ b ^ c;
  endfunction

  function automatic logic [Q_W-1:0] csa_carry(input logic [Q_W-1:0] a, input logic [Q_W-1:0] b,
                                               input logic [Q_W-1:0] c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // |delta| below 2^bits, delta signed 32-bit
  function automatic logic small_delta(input logic [TS_W-1:0] delta, input int unsigned bits);
    logic [TS_W-1:0] high_mask;
    high_mask = '1 << bits;
    return ((delta & high_mask) == '0)
        || (((delta & high_mask) == high_mask) && ((delta & ~high_mask) != '0));
  endfunction

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic              init_done_q;
  logic [FLOW_W-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == FLOW_W'(NUM_FLOWS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // The limit is a setting, registered here so that it does not share the
  // loop's cycle with the path from the register block.
  logic [31:0] map_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_limit_q <= '0;
    end else begin
      map_limit_q <= map_limit_i;
    end
  end

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  event_t                       ev_q             [      1:LAST];
  loop_t                        loop_q           [LOOP_OUT:FAR];

  // Stage 2
  logic    [          TS_W-1:0] s2_ref_ts_q;
  logic    [        TIME_W-1:0] s2_ref_arrival_q;

  // Carried from stage 2 to the loop
  logic    [         LOOP_IN:2] fwd_q;
  logic    [    DISTANCE_W-1:0] distance_q       [   2:LOOP_IN];
  anchor_t                      base_q           [   2:LOOP_IN];
  timing_t                      timing_q         [     2:WRITE];

  // Stage 3
  logic    [          TS_W-1:0] s3_dts_pos_q;
  logic    [          TS_W-1:0] s3_dts_neg_q;
  logic    [          HALF_W:0] s3_diff_lo_q;
  logic    [        HALF_W-1:0] s3_ref_hi_q;

  // Stage 4
  logic                         s4_neg_q;
  logic                         s4_big_q;
  logic    [         MAG_W-1:0] s4_mag_q;
  logic                         s4_huge_q;
  logic    [        DIFF_W-1:0] s4_diff_q;

  // Stage 5
  logic                         s5_neg_q;
  logic                         s5_huge_q;
  logic    [        DIFF_W-1:0] s5_diff_q;
  logic    [           Q_W-1:0] s5_part_q        [       PARTS];

  // Stage 6
  logic                         s6_neg_q;
  logic                         s6_huge_q;
  logic    [        DIFF_W-1:0] s6_diff_q;
  logic    [           Q_W-1:0] s6_sum_q;
  logic    [           Q_W-1:0] s6_carry_q;

  // Stage 7
  logic                         s7_huge_q;
  logic    [          Q_LO_W:0] s7_lo_q;
  logic    [    Q_W-Q_LO_W-1:0] s7_hi0_q;
  logic    [    Q_W-Q_LO_W-1:0] s7_hi1_q;

  // Stage 8
  logic                         s8_huge_q;
  logic    [          QN_W-1:0] s8_q_q;

  // Stage 9
  logic                         s9_huge_q;
  logic                         s9_valid_in_q;
  logic    [          TS_W-1:0] s9_anchor_ts_q;
  logic    [          TS_W-1:0] s9_delta_q;
  logic    [        SUM_LO_W:0] s9_err_lo_q;
  logic    [SUM_W-SUM_LO_W-1:0] s9_err_hi0_q;
  logic    [SUM_W-SUM_LO_W-1:0] s9_err_hi1_q;
  logic                         s9_over_carry_q;
  logic    [               1:0] s9_over_sign_q;
  logic                         s9_under_carry_q;
  logic    [               1:0] s9_under_sign_q;

  // Stage 10
  logic                         s10_jump_q;

  // Stage 11
  logic                         s11_jump_q;
  logic    [          HALF_W:0] s11_lo_q;
  logic    [        HALF_W-1:0] s11_sum_hi_q;
  logic    [        HALF_W-1:0] s11_carry_hi_q;

  // ===========================================================================
  // Memories
  // ===========================================================================

  anchor_t                      anchor_rd;
  logic                         anchor_wr;
  logic    [        FLOW_W-1:0] anchor_wr_addr;
  anchor_t                      anchor_wr_data;
  timing_t                      timing_rd;
  logic                         timing_wr;
  logic    [        FLOW_W-1:0] timing_wr_addr;
  timing_t                      timing_wr_data;
  logic                         in_fire;

  sps_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH($bits(anchor_t))
  ) u_anchor_ram (
      .clk_i    (clk_i),
      .rd_en_i  (in_fire),
      .rd_addr_i(in_flow_i),
      .rd_data_o(anchor_rd),
      .wr_en_i  (anchor_wr),
      .wr_addr_i(anchor_wr_addr),
      .wr_data_i(anchor_wr_data)
  );

  assign timing_wr      = !init_done_q || param_valid_i;
  assign timing_wr_addr = init_done_q ? param_flow_i : init_addr_q;
  assign timing_wr_data = init_done_q ? timing_t'{tick: param_tick_i, delay: param_delay_i} : '0;

  sps_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH($bits(timing_t))
  ) u_timing_ram (
      .clk_i    (clk_i),
      .rd_en_i  (in_fire),
      .rd_addr_i(in_flow_i),
      .rd_data_o(timing_rd),
      .wr_en_i  (timing_wr),
      .wr_addr_i(timing_wr_addr),
      .wr_data_i(timing_wr_data)
  );

  // ===========================================================================
  // Stage 0: accept
  // ===========================================================================

  logic   [FLIGHT_W-1:0] flight_q;
  logic   [ COUNT_W-1:0] out_count;
  logic                  room;
  logic                  hold;
  logic                  push;
  event_t                in_event;

  // A packet of the flow accepted in the previous cycle has not yet closed
  // its loop, so the next one of the same flow waits a cycle.
  // Gated by the input valid, so the payload of an idle input never
  // reaches the ready
  assign hold = in_valid_i && ev_q[1].valid && (ev_q[1].map || ev_q[1].clear)
             && (in_map_i || in_clear_i) && (ev_q[1].flow == in_flow_i);

  assign room = (32'(out_count) + 32'(flight_q)) < DEPTH;
  assign in_ready_o = init_done_q && room && !hold;
  assign in_fire = in_valid_i && in_ready_o;
  assign push = ev_q[LAST].valid;

  assign in_event = '{
          valid: in_fire,
          flow : in_flow_i,
          map: in_map_i,
          clear: in_clear_i,
          anchor: in_anchor_i,
          timestamp: in_timestamp_i,
          arrival: in_arrival_i,
          payload: in_payload_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(in_fire) - FLIGHT_W'(push);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 1; k <= LAST; k++) begin
        ev_q[k] <= '0;
      end
    end else begin
      ev_q[1] <= in_event;
      for (int unsigned k = 2; k <= LAST; k++) begin
        ev_q[k] <= ev_q[k-1];
      end
    end
  end

  // ===========================================================================
  // Stage 1: reference packet
  // ===========================================================================

  // The newest packet of the flow that has not yet written the anchor memory
  // is the reference. Without one, the memory holds the last packet.
  logic                  fwd;
  logic [DISTANCE_W-1:0] distance;
  logic [      TS_W-1:0] ref_ts;
  logic [    TIME_W-1:0] ref_arrival;

  always_comb begin
    fwd         = 1'b0;
    distance    = '0;
    ref_ts      = anchor_rd.last_ts;
    ref_arrival = anchor_rd.last_arrival;
    for (int unsigned k = LAST; k >= 3; k--) begin
      if (ev_q[k].valid && (ev_q[k].map || ev_q[k].clear) && (ev_q[k].flow == ev_q[1].flow)) begin
        fwd         = 1'b1;
        distance    = DISTANCE_W'(k - 1);
        ref_ts      = ev_q[k].timestamp;
        ref_arrival = ev_q[k].arrival;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s2_ref_ts_q      <= ref_ts;
    s2_ref_arrival_q <= ref_arrival;
    distance_q[2]    <= distance;
    base_q[2]        <= anchor_rd;
    timing_q[2]      <= timing_rd;
    for (int unsigned k = 3; k <= LOOP_IN; k++) begin
      distance_q[k] <= distance_q[k-1];
      base_q[k] <= base_q[k-1];
    end
    for (int unsigned k = 3; k <= WRITE; k++) begin
      timing_q[k] <= timing_q[k-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q <= '0;
    end else begin
      fwd_q <= {fwd_q[LOOP_IN-1:2], fwd};
    end
  end

  // ===========================================================================
  // Stage 2: timestamp and arrival differences
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    s3_dts_pos_q <= ev_q[2].timestamp - s2_ref_ts_q;
    s3_dts_neg_q <= s2_ref_ts_q - ev_q[2].timestamp;
    s3_diff_lo_q <= {1'b0, s2_ref_arrival_q[HALF_W-1:0]} - {1'b0, ev_q[2].arrival[HALF_W-1:0]};
    s3_ref_hi_q  <= s2_ref_arrival_q[TIME_W-1:HALF_W];
  end

  // ===========================================================================
  // Stage 3: magnitude, arrival difference clipped
  // ===========================================================================

  logic [  TS_W-1:0] mag_full;
  logic [TIME_W-1:0] diff_full;

  assign mag_full = s3_dts_pos_q[TS_W-1] ? s3_dts_neg_q : s3_dts_pos_q;
  assign diff_full = {
    s3_ref_hi_q - ev_q[3].arrival[TIME_W-1:HALF_W] - HALF_W'(s3_diff_lo_q[HALF_W]),
    s3_diff_lo_q[HALF_W-1:0]
  };

  always_ff @(posedge clk_i) begin
    s4_neg_q  <= s3_dts_pos_q[TS_W-1];
    s4_big_q  <= mag_full[TS_W-1:MAG_W] != '0;
    s4_mag_q  <= mag_full[MAG_W-1:0];
    s4_huge_q <= (diff_full[TIME_W-1:DIFF_W-1] != '0) && (diff_full[TIME_W-1:DIFF_W-1] != '1);
    s4_diff_q <= diff_full[DIFF_W-1:0];
  end

  // ===========================================================================
  // Stage 4: partial products of |dts| x tick
  // ===========================================================================

  // Eight products of at most 13 x 14 bits, each shorter than a 16 x 16
  // multiply, so one fits a stage.
  logic [        MAG_LO_W-1:0] mag_lo;
  logic [        MAG_HI_W-1:0] mag_hi;
  logic [         CHUNK_W-1:0] chunk  [CHUNKS];
  logic [MAG_LO_W+CHUNK_W-1:0] prod_lo[CHUNKS];
  logic [MAG_HI_W+CHUNK_W-1:0] prod_hi[CHUNKS];

  assign mag_lo = s4_mag_q[MAG_LO_W-1:0];
  assign mag_hi = s4_mag_q[MAG_W-1:MAG_LO_W];

  always_comb begin
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      chunk[k]   = timing_q[4].tick[k*CHUNK_W+:CHUNK_W];
      prod_lo[k] = mag_lo * chunk[k];
      prod_hi[k] = mag_hi * chunk[k];
    end
  end

  always_ff @(posedge clk_i) begin
    s5_neg_q  <= s4_neg_q;
    s5_huge_q <= s4_huge_q || s4_big_q;
    s5_diff_q <= s4_diff_q;
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      s5_part_q[2*k]   <= Q_W'(prod_lo[k]) << (k * CHUNK_W);
      s5_part_q[2*k+1] <= Q_W'(prod_hi[k]) << (k * CHUNK_W + MAG_LO_W);
    end
  end

  // ===========================================================================
  // Stage 5: product reduced to sum and carry
  // ===========================================================================

  logic [Q_W-1:0] tree_sum  [6];
  logic [Q_W-1:0] tree_carry[6];

  always_comb begin
    // 8 -> 6
    tree_sum[0]   = csa_sum(s5_part_q[0], s5_part_q[1], s5_part_q[2]);
    tree_carry[0] = csa_carry(s5_part_q[0], s5_part_q[1], s5_part_q[2]);
    tree_sum[1]   = csa_sum(s5_part_q[3], s5_part_q[4], s5_part_q[5]);
    tree_carry[1] = csa_carry(s5_part_q[3], s5_part_q[4], s5_part_q[5]);
    // 6 -> 4
    tree_sum[2]   = csa_sum(tree_sum[0], tree_carry[0], tree_sum[1]);
    tree_carry[2] = csa_carry(tree_sum[0], tree_carry[0], tree_sum[1]);
    tree_sum[3]   = csa_sum(tree_carry[1], s5_part_q[6], s5_part_q[7]);
    tree_carry[3] = csa_carry(tree_carry[1], s5_part_q[6], s5_part_q[7]);
    // 4 -> 3
    tree_sum[4]   = csa_sum(tree_sum[2], tree_carry[2], tree_sum[3]);
    tree_carry[4] = csa_carry(tree_sum[2], tree_carry[2], tree_sum[3]);
    // 3 -> 2
    tree_sum[5]   = csa_sum(tree_sum[4], tree_carry[4], tree_carry[3]);
    tree_carry[5] = csa_carry(tree_sum[4], tree_carry[4], tree_carry[3]);
  end

  always_ff @(posedge clk_i) begin
    s6_neg_q   <= s5_neg_q;
    s6_huge_q  <= s5_huge_q;
    s6_diff_q  <= s5_diff_q;
    s6_sum_q   <= tree_sum[5];
    s6_carry_q <= tree_carry[5];
  end

  // ===========================================================================
  // Stage 6: q = arrival difference +/- product, two halves
  // ===========================================================================

  // A negative product enters as ~sum + ~carry + 2. One of the two ones goes
  // into the free low bit of the carry vector, the other is the carry in.
  logic [Q_W-1:0] diff_fixed;
  logic [Q_W-1:0] prod_sum;
  logic [Q_W-1:0] prod_carry;
  logic [Q_W-1:0] q_sum;
  logic [Q_W-1:0] q_carry;

  assign diff_fixed = {{(Q_W - DIFF_W - FRAC_W) {s6_diff_q[DIFF_W-1]}}, s6_diff_q, FRAC_W'(0)};
  assign prod_sum   = s6_neg_q ? ~s6_sum_q : s6_sum_q;
  assign prod_carry = s6_neg_q ? ~s6_carry_q : s6_carry_q;
  assign q_sum      = csa_sum(diff_fixed, prod_sum, prod_carry);
  assign q_carry    = csa_carry(diff_fixed, prod_sum, prod_carry) | Q_W'(s6_neg_q);

  always_ff @(posedge clk_i) begin
    s7_huge_q <= s6_huge_q;
    s7_lo_q   <= {1'b0, q_sum[Q_LO_W-1:0]} + {1'b0, q_carry[Q_LO_W-1:0]} + (Q_LO_W + 1)'(s6_neg_q);
    s7_hi0_q  <= q_sum[Q_W-1:Q_LO_W] + q_carry[Q_W-1:Q_LO_W];
    s7_hi1_q  <= q_sum[Q_W-1:Q_LO_W] + q_carry[Q_W-1:Q_LO_W] + 1'b1;
  end

  // ===========================================================================
  // Stage 7: q assembled and range checked
  // ===========================================================================

  logic [Q_W-1:0] q_full;

  assign q_full = {s7_lo_q[Q_LO_W] ? s7_hi1_q : s7_hi0_q, s7_lo_q[Q_LO_W-1:0]};

  always_ff @(posedge clk_i) begin
    s8_huge_q <= s7_huge_q || ((q_full[Q_W-1:QN_W-1] != '0) && (q_full[Q_W-1:QN_W-1] != '1));
    s8_q_q    <= q_full[QN_W-1:0];
  end

  // ===========================================================================
  // Stage 8: loop, error sum and limit compares in halves
  // ===========================================================================

  // The error of the reference comes from the loop output of the packet
  // distance stages ahead, or from the memory when no packet of the flow was in
  // flight.
  loop_t                      loop_in;
  logic  [         SUM_W-1:0] err_a;
  logic  [         SUM_W-1:0] err_b;
  logic  [         SUM_W-1:0] limit_fixed;
  logic  [         SUM_W-1:0] over_sum;
  logic  [         SUM_W-1:0] over_carry;
  logic  [         SUM_W-1:0] under_sum;
  logic  [         SUM_W-1:0] under_carry;
  logic  [        SUM_LO_W:0] over_lo;
  logic  [        SUM_LO_W:0] under_lo;
  logic  [SUM_W-SUM_LO_W-1:0] over_hi0;
  logic  [SUM_W-SUM_LO_W-1:0] over_hi1;
  logic  [SUM_W-SUM_LO_W-1:0] under_hi0;
  logic  [SUM_W-SUM_LO_W-1:0] under_hi1;

  always_comb begin
    loop_in = '{
        valid: base_q[LOOP_IN].valid,
        anchor_ts: base_q[LOOP_IN].anchor_ts,
        error: base_q[LOOP_IN].last_error
    };
    if (fwd_q[LOOP_IN]) begin
      for (int unsigned k = LOOP_OUT; k <= FAR; k++) begin
        if (32'(distance_q[LOOP_IN]) + LOOP_IN == k) begin
          loop_in = loop_q[k];
        end
      end
    end
  end

  always_comb begin
    logic [SUM_W-1:0] t_sum;
    logic [SUM_W-1:0] t_carry;
    err_a       = SUM_W'($signed(loop_in.error));
    err_b       = SUM_W'($signed(s8_q_q));
    limit_fixed = SUM_W'({map_limit_q, FRAC_W'(0)});
    t_sum       = err_a ^ err_b ^ ~limit_fixed;
    t_carry     = ((err_a & err_b) | (err_a & ~limit_fixed) | (err_b & ~limit_fixed)) << 1;
    over_sum    = t_sum;
    over_carry  = t_carry;
    t_sum       = err_a ^ err_b ^ limit_fixed;
    t_carry     = ((err_a & err_b) | (err_a & limit_fixed) | (err_b & limit_fixed)) << 1;
    under_sum   = t_sum;
    under_carry = t_carry;
  end

  assign over_lo   = {1'b0, over_sum[SUM_LO_W-1:0]} + {1'b0, over_carry[SUM_LO_W-1:0]};
  assign under_lo  = {1'b0, under_sum[SUM_LO_W-1:0]} + {1'b0, under_carry[SUM_LO_W-1:0]};
  assign over_hi0  = over_sum[SUM_W-1:SUM_LO_W] + over_carry[SUM_W-1:SUM_LO_W];
  assign over_hi1  = over_hi0 + 1'b1;
  assign under_hi0 = under_sum[SUM_W-1:SUM_LO_W] + under_carry[SUM_W-1:SUM_LO_W];
  assign under_hi1 = under_hi0 + 1'b1;

  always_ff @(posedge clk_i) begin
    s9_huge_q        <= s8_huge_q;
    s9_valid_in_q    <= loop_in.valid;
    s9_anchor_ts_q   <= loop_in.anchor_ts;
    s9_delta_q       <= ev_q[LOOP_IN].timestamp - loop_in.anchor_ts;
    s9_err_lo_q      <= {1'b0, err_a[SUM_LO_W-1:0]} + {1'b0, err_b[SUM_LO_W-1:0]};
    s9_err_hi0_q     <= err_a[SUM_W-1:SUM_LO_W] + err_b[SUM_W-1:SUM_LO_W];
    s9_err_hi1_q     <= err_a[SUM_W-1:SUM_LO_W] + err_b[SUM_W-1:SUM_LO_W] + 1'b1;
    s9_over_carry_q  <= over_lo[SUM_LO_W];
    s9_over_sign_q   <= {over_hi1[SUM_W-SUM_LO_W-1], over_hi0[SUM_W-SUM_LO_W-1]};
    s9_under_carry_q <= under_lo[SUM_LO_W];
    s9_under_sign_q  <= {under_hi1[SUM_W-SUM_LO_W-1], under_hi0[SUM_W-SUM_LO_W-1]};
  end

  // ===========================================================================
  // Stage 9: loop, decision
  // ===========================================================================

  logic  [SUM_W-1:0] err;
  logic              over;
  logic              under;
  logic              jump_limit;
  logic              reanchor;
  logic              advance;
  loop_t             loop_out;

  assign err = {s9_err_lo_q[SUM_LO_W] ? s9_err_hi1_q : s9_err_hi0_q, s9_err_lo_q[SUM_LO_W-1:0]};
  assign over = !s9_over_sign_q[s9_over_carry_q];
  assign under = s9_under_sign_q[s9_under_carry_q];

  assign jump_limit = !small_delta(s9_delta_q, 24) || over || under || s9_huge_q;
  assign reanchor = ev_q[9].anchor || !s9_valid_in_q || jump_limit;
  assign advance = !small_delta(s9_delta_q, 20);

  always_comb begin
    loop_out.valid     = !ev_q[9].clear;
    loop_out.error     = reanchor ? '0 : err[ERROR_W-1:0];
    loop_out.anchor_ts = (reanchor || advance) ? ev_q[9].timestamp : s9_anchor_ts_q;
  end

  always_ff @(posedge clk_i) begin
    loop_q[LOOP_OUT] <= loop_out;
    for (int unsigned k = LOOP_OUT + 1; k <= FAR; k++) begin
      loop_q[k] <= loop_q[k-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_jump_q <= 1'b0;
    end else begin
      s10_jump_q <= ev_q[9].map && !ev_q[9].anchor && s9_valid_in_q && jump_limit;
    end
  end

  // ===========================================================================
  // Stage 10: anchor write, deadline low half
  // ===========================================================================

  // deadline = arrival + ceil(error) + delay
  logic [TIME_W-1:0] dl_a;
  logic [TIME_W-1:0] dl_b;
  logic [TIME_W-1:0] dl_c;
  logic [TIME_W-1:0] dl_sum;
  logic [TIME_W-1:0] dl_carry;
  logic              frac_up;

  assign anchor_wr = !init_done_q || (ev_q[WRITE].valid && (ev_q[WRITE].map || ev_q[WRITE].clear));
  assign anchor_wr_addr = init_done_q ? ev_q[WRITE].flow : init_addr_q;
  assign anchor_wr_data = init_done_q ? anchor_t
'{
          valid: loop_q[LOOP_OUT].valid,
          anchor_ts: loop_q[LOOP_OUT].anchor_ts,
          last_ts: ev_q[WRITE].timestamp,
          last_arrival: ev_q[WRITE].arrival,
          last_error: loop_q[LOOP_OUT].error
      }
      : '0;

  assign frac_up = loop_q[LOOP_OUT].error[FRAC_W-1:0] != '0;
  assign dl_a = ev_q[WRITE].arrival;
  assign dl_b = TIME_W'($signed(loop_q[LOOP_OUT].error[ERROR_W-1:FRAC_W]));
  assign dl_c = TIME_W'(timing_q[WRITE].delay);
  assign dl_sum = dl_a ^ dl_b ^ dl_c;
  assign dl_carry = (((dl_a & dl_b) | (dl_a & dl_c) | (dl_b & dl_c)) << 1) | TIME_W'(frac_up);

  always_ff @(posedge clk_i) begin
    s11_jump_q     <= s10_jump_q;
    s11_lo_q       <= {1'b0, dl_sum[HALF_W-1:0]} + {1'b0, dl_carry[HALF_W-1:0]};
    s11_sum_hi_q   <= dl_sum[TIME_W-1:HALF_W];
    s11_carry_hi_q <= dl_carry[TIME_W-1:HALF_W];
  end

  // ===========================================================================
  // Stage 11: deadline high half, output queue
  // ===========================================================================

  logic [TIME_W-1:0] deadline;
  logic [ OUT_W-1:0] out_data;
  logic              push_ready;

  assign deadline = {
    s11_sum_hi_q + s11_carry_hi_q + HALF_W'(s11_lo_q[HALF_W]), s11_lo_q[HALF_W-1:0]
  };

  sps_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(OUT_W)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push),
      .push_data_i ({ev_q[LAST].flow, deadline, s11_jump_q, ev_q[LAST].payload}),
      .push_ready_o(push_ready),
      .pop_valid_o (out_valid_o),
      .pop_data_o  (out_data),
      .pop_ready_i (out_ready_i),
      .count_o     (out_count)
  );

  assign {out_flow_o, out_deadline_o, out_jump_o, out_payload_o} = out_data;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT_KNOWN(a_tm_ready_known, in_ready_o)
  `SPS_ASSERT_KNOWN(a_tm_out_known, out_valid_o)
  `SPS_ASSERT(a_tm_no_overflow, push |-> push_ready)
  `SPS_ASSERT(
      a_tm_error_range,
      ev_q[9].valid && !reanchor |-> (err[SUM_W-1:ERROR_W-1] == '0) || (err[SUM_W-1:ERROR_W-1] == '1))
  `SPS_ASSERT(a_tm_flight_range, 32'(flight_q) <= LAST)
  `SPS_ASSERT(
      a_tm_no_adjacent,
      !(ev_q[2].valid && ev_q[1].valid && (ev_q[1].map || ev_q[1].clear) && (ev_q[2].map || ev_q[2].clear) && (ev_q[1].flow == ev_q[2].flow)))
  `SPS_ASSERT_HANDSHAKE(a_tm_out, out_valid_o, out_ready_i, out_data)
  `SPS_COVER(c_tm_forward, ev_q[1].valid && ev_q[1].map && fwd)
  `SPS_COVER(c_tm_hold, in_valid_i && hold)
  `SPS_COVER(c_tm_jump, s10_jump_q)

endmodule
