// =============================================================================
// sps_merge_state.sv : per-flow sequence state read-modify-write
// =============================================================================

module sps_merge_state
  import sps_pkg::*;
  import sps_merge_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic  [RUN_COUNT_W-1:0] resync_k_i,
    input logic  [           31:0] stale_window_i,
    input logic  [           31:0] leg_holdoff_i,
    input logic                    param_valid_i,
    input logic  [     FLOW_W-1:0] param_flow_i,
    input ring_t                   param_ring_i,

    // Initialization
    input logic              init_i,
    input logic [FLOW_W-1:0] init_addr_i,

    // Admitted event
    input logic         valid_i,
    input merge_event_t event_i,

    // Slots held at the slot manager
    output logic [FLOW_W-1:0] probe_flow_o,
    input  logic              probe_held_i,

    // Outcome, five cycles later
    output logic       valid_o,
    output rules_out_t out_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Misses leave the state alone, every other event writes it back
  function automatic logic writes_state_of(input event_kind_e kind, input logic hit);
    return (kind == EV_COMMAND) || (kind == EV_FREE) || ((kind == EV_PACKET) && hit);
  endfunction

  // A gap between two times is split so that no stage holds a 64-bit
  // subtraction. The fits flag is set when the gap is below 2^32 ns.
  typedef struct packed {
    logic        fits;
    logic [31:0] low;
  } gap_t;

  function automatic gap_t time_gap(input logic [TIME_W-1:0] later,
                                    input logic [TIME_W-1:0] earlier);
    gap_t        gap;
    logic [32:0] low;
    logic [31:0] high;
    low      = {1'b0, later[31:0]} - {1'b0, earlier[31:0]};
    high     = later[TIME_W-1:32] - earlier[TIME_W-1:32];
    gap.fits = (high == 32'(low[32]));
    gap.low  = low[31:0];
    return gap;
  endfunction

  function automatic logic below_limit(input gap_t gap, input logic [31:0] limit);
    return gap.fits && (gap.low < limit);
  endfunction

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  // Stage 2 holds the RAM read data, stage 4 runs the rules, stage 5 writes
  // the state back and stage 6 is the output.
  logic                        s2_valid_q;
  merge_event_t                s2_event_q;
  logic         [   EXT_W-1:0] s2_free_next_q;
  gap_t                        s2_gap1_q;
  gap_t                        s2_gap2_q;

  logic                        s3_valid_q;
  merge_event_t                s3_event_q;
  logic         [   EXT_W-1:0] s3_free_next_q;
  flow_state_t                 s3_state_q;
  ring_t                       s3_ring_q;
  logic         [   SEQ_W-1:0] s3_size_q;
  logic         [   SEQ_W-1:0] s3_floor_q;
  logic                        s3_stale1_q;
  logic                        s3_hold1_q;
  logic                        s3_stale2_q;
  logic                        s3_hold2_q;

  logic                        s4_valid_q;
  merge_event_t                s4_event_q;
  logic                        s4_held_q;
  logic         [   EXT_W-1:0] s4_free_next_q;
  flow_state_t                 s4_state_q;
  ring_t                       s4_ring_q;
  logic         [   SEQ_W-1:0] s4_size_q;
  logic         [   SEQ_W-1:0] s4_floor_q;
  logic                        s4_near_q;
  logic                        s4_stale1_q;
  logic                        s4_hold1_q;
  logic                        s4_stale2_q;
  logic                        s4_hold2_q;
  logic                        s4_use2_stale_q;
  logic         [NUM_LEGS-1:0] s4_use2_hold_q;
  gap_t                        s4_since_resync_q;
  gap_t         [NUM_LEGS-1:0] s4_since_seen_q;

  logic                        s5_valid_q;
  logic                        s5_write_q;
  logic                        s5_slot_op_q;
  logic         [  FLOW_W-1:0] s5_flow_q;
  flow_state_t                 s5_state_q;
  outcome_e                    s5_outcome_q;
  logic                        s5_claim_q;
  logic         [   EXT_W-1:0] s5_ext_base_q;
  logic         [   REL_W-1:0] s5_ext_rel_q;
  ring_t                       s5_ring_q;
  logic                        s5_resync_set_q;
  logic         [NUM_LEGS-1:0] s5_seen_set_q;

  logic                        s6_write_q;
  logic         [  FLOW_W-1:0] s6_flow_q;
  flow_state_t                 s6_state_q;
  logic                        s6_valid_q;
  rules_out_t                  s6_out_q;

  // ===========================================================================
  // Memories
  // ===========================================================================

  flow_state_t                 state_rd;
  ring_t                       ring_rd;
  logic                        state_wr;
  logic         [  FLOW_W-1:0] state_wr_addr;
  flow_state_t                 state_wr_data;
  logic                        ring_wr;
  logic         [  FLOW_W-1:0] ring_wr_addr;
  ring_t                       ring_wr_data;

  assign state_wr      = init_i || s5_write_q;
  assign state_wr_addr = init_i ? init_addr_i : s5_flow_q;
  assign state_wr_data = init_i ? '0 : s5_state_q;
  assign ring_wr       = init_i || param_valid_i;
  assign ring_wr_addr  = init_i ? init_addr_i : param_flow_i;
  assign ring_wr_data  = init_i ? '0 : param_ring_i;

  sps_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(FLOW_STATE_W)
  ) u_state_ram (
      .clk_i    (clk_i),
      .rd_en_i  (valid_i),
      .rd_addr_i(event_i.flow),
      .rd_data_o(state_rd),
      .wr_en_i  (state_wr),
      .wr_addr_i(state_wr_addr),
      .wr_data_i(state_wr_data)
  );

  sps_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(RING_W)
  ) u_ring_ram (
      .clk_i    (clk_i),
      .rd_en_i  (valid_i),
      .rd_addr_i(event_i.flow),
      .rd_data_o(ring_rd),
      .wr_en_i  (ring_wr),
      .wr_addr_i(ring_wr_addr),
      .wr_data_i(ring_wr_data)
  );

  // ===========================================================================
  // Stage 1: read, time gaps to the two events ahead
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q     <= 1'b0;
      s2_event_q     <= '0;
      s2_free_next_q <= '0;
      s2_gap1_q      <= '0;
      s2_gap2_q      <= '0;
    end else begin
      s2_valid_q     <= valid_i;
      s2_event_q     <= event_i;
      s2_free_next_q <= event_i.free_ext + 1'b1;
      s2_gap1_q      <= time_gap(event_i.stamp, s2_event_q.stamp);
      s2_gap2_q      <= time_gap(event_i.stamp, s3_event_q.stamp);
    end
  end

  // ===========================================================================
  // Stage 2: merge writes that the read missed
  // ===========================================================================

  // The read misses the writes of the four events ahead. Events three and
  // four ahead have written or are writing now, so they are merged here.
  flow_state_t s2_state;
  logic        s2_match5;
  logic        s2_match6;

  assign s2_match5 = s5_write_q && (s5_flow_q == s2_event_q.flow);
  assign s2_match6 = s6_write_q && (s6_flow_q == s2_event_q.flow);

  always_comb begin
    if (s2_match5) begin
      s2_state = s5_state_q;
    end else if (s2_match6) begin
      s2_state = s6_state_q;
    end else begin
      s2_state = state_rd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q     <= 1'b0;
      s3_event_q     <= '0;
      s3_free_next_q <= '0;
      s3_state_q     <= '0;
      s3_ring_q      <= '0;
      s3_size_q      <= '0;
      s3_floor_q     <= '0;
      s3_stale1_q    <= 1'b0;
      s3_hold1_q     <= 1'b0;
      s3_stale2_q    <= 1'b0;
      s3_hold2_q     <= 1'b0;
    end else begin
      s3_valid_q     <= s2_valid_q;
      s3_event_q     <= s2_event_q;
      s3_free_next_q <= s2_free_next_q;
      s3_state_q     <= s2_state;
      s3_ring_q      <= ring_rd;
      s3_size_q      <= ring_size(ring_rd.ring_log);
      s3_floor_q     <= SEQ_W'(-ring_size(ring_rd.ring_log));
      s3_stale1_q    <= below_limit(s2_gap1_q, stale_window_i);
      s3_hold1_q     <= !below_limit(s2_gap1_q, leg_holdoff_i);
      s3_stale2_q    <= below_limit(s2_gap2_q, stale_window_i);
      s3_hold2_q     <= !below_limit(s2_gap2_q, leg_holdoff_i);
    end
  end

  // ===========================================================================
  // Stage 3: merge the event two ahead, time since stored events
  // ===========================================================================

  // A stored time changed by an event two ahead is that event's own stamp,
  // so its comparison comes from the gap between the two stamps and the
  // subtraction below needs no forwarding.
  flow_state_t                s3_state;
  logic                       s3_match5;
  logic                       s3_near;
  logic                       s4_writes;
  logic        [NUM_LEGS-1:0] s3_use2_hold;

  assign s3_match5 = s5_write_q && (s5_flow_q == s3_event_q.flow);
  assign s3_state  = s3_match5 ? s5_state_q : s3_state_q;
  assign s4_writes = s4_valid_q && writes_state_of(s4_event_q.kind, s4_event_q.hit);
  assign s3_near   = s3_valid_q && s4_writes && (s4_event_q.flow == s3_event_q.flow);

  always_comb begin
    for (int l = 0; l < NUM_LEGS; l++) begin
      s3_use2_hold[l] = s3_match5 && s5_seen_set_q[l];
    end
  end

  // A claim or FREE of the flow that the slot manager has not yet counted
  // holds the flow. The test is made here and registered to keep it off the
  // rules stage. The slot manager answers for stages 6 to 11 and stage 5 is
  // compared here, and the event just ahead is added in stage 4.
  logic s3_held;

  assign probe_flow_o = s3_event_q.flow;
  assign s3_held      = probe_held_i || (s5_slot_op_q && (s5_flow_q == s3_event_q.flow));

  logic [RUN_COUNT_W-1:0] s4_run_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q        <= 1'b0;
      s4_event_q        <= '0;
      s4_held_q         <= 1'b0;
      s4_free_next_q    <= '0;
      s4_state_q        <= '0;
      s4_ring_q         <= '0;
      s4_size_q         <= '0;
      s4_floor_q        <= '0;
      s4_run_length_q   <= '0;
      s4_near_q         <= 1'b0;
      s4_stale1_q       <= 1'b0;
      s4_hold1_q        <= 1'b0;
      s4_stale2_q       <= 1'b0;
      s4_hold2_q        <= 1'b0;
      s4_use2_stale_q   <= 1'b0;
      s4_use2_hold_q    <= '0;
      s4_since_resync_q <= '0;
      s4_since_seen_q   <= '0;
    end else begin
      s4_valid_q        <= s3_valid_q;
      s4_event_q        <= s3_event_q;
      s4_held_q         <= s3_held;
      s4_free_next_q    <= s3_free_next_q;
      s4_state_q        <= s3_state;
      s4_ring_q         <= s3_ring_q;
      s4_size_q         <= s3_size_q;
      s4_floor_q        <= s3_floor_q;
      s4_run_length_q   <= run_length(resync_k_i, s3_ring_q.ring_log);
      s4_near_q         <= s3_near;
      s4_stale1_q       <= s3_stale1_q;
      s4_hold1_q        <= s3_hold1_q;
      s4_stale2_q       <= s3_stale2_q;
      s4_hold2_q        <= s3_hold2_q;
      s4_use2_stale_q   <= s3_match5 && s5_resync_set_q;
      s4_use2_hold_q    <= s3_use2_hold;
      s4_since_resync_q <= time_gap(s3_event_q.stamp, s3_state_q.resync_time);
      for (int l = 0; l < NUM_LEGS; l++) begin
        s4_since_seen_q[l] <= time_gap(s3_event_q.stamp, s3_state_q.seen_time[l]);
      end
    end
  end

  // ===========================================================================
  // Stage 4: rules, with the event just ahead forwarded
  // ===========================================================================

  flow_state_t                s4_state;
  logic                       s4_fwd1;
  logic                       stale_recent;
  logic        [NUM_LEGS-1:0] holdoff_passed;
  flow_state_t                rules_state;
  outcome_e                   rules_outcome;
  logic                       rules_claim;
  logic        [   EXT_W-1:0] rules_ext_base;
  logic        [   REL_W-1:0] rules_ext_rel;
  logic                       rules_resync_set;
  logic        [NUM_LEGS-1:0] rules_seen_set;
  logic                       flow_held;

  assign s4_fwd1   = s4_near_q;
  assign flow_held = s4_held_q || (s4_near_q && s5_slot_op_q);
  assign s4_state = s4_fwd1 ? s5_state_q : s4_state_q;

  always_comb begin
    if (s4_fwd1 && s5_resync_set_q) begin
      stale_recent = s4_stale1_q;
    end else if (s4_use2_stale_q) begin
      stale_recent = s4_stale2_q;
    end else begin
      stale_recent = below_limit(s4_since_resync_q, stale_window_i);
    end
    for (int l = 0; l < NUM_LEGS; l++) begin
      if (s4_fwd1 && s5_seen_set_q[l]) begin
        holdoff_passed[l] = s4_hold1_q;
      end else if (s4_use2_hold_q[l]) begin
        holdoff_passed[l] = s4_hold2_q;
      end else begin
        holdoff_passed[l] = !below_limit(s4_since_seen_q[l], leg_holdoff_i);
      end
    end
  end

  sps_merge_rules u_rules (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .event_i         (s4_event_q),
      .free_next_i     (s4_free_next_q),
      .state_i         (s4_state),
      .ring_size_i     (s4_size_q),
      .ring_floor_i    (s4_floor_q),
      .stale_recent_i  (stale_recent),
      .holdoff_passed_i(holdoff_passed),
      .run_length_i    (s4_run_length_q),
      .flow_held_i     (flow_held),
      .state_o         (rules_state),
      .outcome_o       (rules_outcome),
      .claim_o         (rules_claim),
      .ext_base_o      (rules_ext_base),
      .ext_rel_o       (rules_ext_rel),
      .resync_set_o    (rules_resync_set),
      .seen_set_o      (rules_seen_set)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q      <= 1'b0;
      s5_write_q      <= 1'b0;
      s5_slot_op_q    <= 1'b0;
      s5_flow_q       <= '0;
      s5_state_q      <= '0;
      s5_outcome_q    <= OUT_NONE;
      s5_claim_q      <= 1'b0;
      s5_ext_base_q   <= '0;
      s5_ext_rel_q    <= '0;
      s5_ring_q       <= '0;
      s5_resync_set_q <= 1'b0;
      s5_seen_set_q   <= '0;
    end else begin
      s5_valid_q      <= s4_valid_q;
      s5_write_q      <= s4_writes;
      s5_slot_op_q    <= s4_valid_q && (rules_claim || (s4_event_q.kind == EV_FREE));
      s5_flow_q       <= s4_event_q.flow;
      s5_state_q      <= rules_state;
      s5_outcome_q    <= s4_valid_q ? rules_outcome : OUT_NONE;
      s5_claim_q      <= s4_valid_q && rules_claim;
      s5_ext_base_q   <= rules_ext_base;
      s5_ext_rel_q    <= rules_ext_rel;
      s5_ring_q       <= s4_ring_q;
      s5_resync_set_q <= s4_valid_q && rules_resync_set;
      s5_seen_set_q   <= s4_valid_q ? rules_seen_set : '0;
    end
  end

  // ===========================================================================
  // Stage 5: write back, extended sequence
  // ===========================================================================

  logic [EXT_W-1:0] s5_ext;

  assign s5_ext = s5_ext_base_q + {{(EXT_W - REL_W) {s5_ext_rel_q[REL_W-1]}}, s5_ext_rel_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_write_q <= 1'b0;
      s6_flow_q  <= '0;
      s6_state_q <= '0;
      s6_valid_q <= 1'b0;
      s6_out_q   <= '0;
    end else begin
      s6_write_q       <= s5_write_q;
      s6_flow_q        <= s5_flow_q;
      s6_state_q       <= s5_state_q;
      s6_valid_q       <= s5_valid_q;
      s6_out_q.outcome <= s5_outcome_q;
      s6_out_q.claim   <= s5_claim_q;
      s6_out_q.ext     <= s5_ext;
      s6_out_q.ring    <= s5_ring_q;
    end
  end

  assign valid_o = s6_valid_q;
  assign out_o   = s6_out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_state_no_event_in_init, init_i |-> !valid_i)
  `SPS_ASSERT_KNOWN(a_state_out_known, valid_o)
  `SPS_COVER(c_state_fwd1, s4_valid_q && s4_fwd1)
  `SPS_COVER(c_state_fwd2, s3_valid_q && s3_match5)
  `SPS_COVER(c_state_fwd3, s2_valid_q && s2_match5)
  `SPS_COVER(c_state_fwd4, s2_valid_q && !s2_match5 && s2_match6)
  `SPS_COVER(c_state_resync, s5_resync_set_q)
  `SPS_COVER(c_state_resync_far, s5_outcome_q == OUT_RESYNC_FAR)
  `SPS_COVER(c_state_restart, s5_outcome_q == OUT_RESTART)
  `SPS_COVER(c_state_held_by_next, s4_valid_q && !s4_held_q && s4_near_q && s5_slot_op_q)
  `SPS_COVER(c_state_held_by_stage5, s3_valid_q && !probe_held_i && s3_held)

`ifdef SPS_ASSERTIONS_ON
  // H stays between B - 1 and B + 2^15 - 1, the range the window tests rely on
  logic high_in_range;

  assign high_in_range = !s5_state_q.high_rel[SEQ_W-1] || (s5_state_q.high_rel == '1);

  `SPS_ASSERT(a_state_high_in_range, s5_write_q && s5_state_q.started |-> high_in_range)

  // A packet is claimed only inside the window [B, B + N)
  logic [REL_W-1:0] claim_limit;

  assign claim_limit = REL_W'(ring_size(s5_ring_q.ring_log));

  `SPS_ASSERT(a_state_claim_in_window, s5_claim_q |-> (s5_ext_rel_q < claim_limit))

  // Every event must see the last state written to its flow. The shadow
  // holds every write that reached the RAM, and the event just ahead is
  // forwarded in stage 4 itself.
  flow_state_t shadow_q[NUM_FLOWS];

  always_ff @(posedge clk_i) begin
    if (state_wr) begin
      shadow_q[state_wr_addr] <= state_wr_data;
    end
  end

  flow_state_t last_written;

  assign last_written = (s5_write_q && (s5_flow_q == s4_event_q.flow)) ? s5_state_q
                      : shadow_q[s4_event_q.flow];

  `SPS_ASSERT(a_state_forwarding, s4_writes |-> (s4_state == last_written))
`endif

endmodule
