// =============================================================================
// sps_merge_rules.sv : sequence window, stale and resync rules
// =============================================================================

module sps_merge_rules
  import sps_pkg::*;
  import sps_merge_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  merge_event_t                   event_i,
    input  logic         [      EXT_W-1:0] free_next_i,
    input  flow_state_t                    state_i,
    input  logic         [      SEQ_W-1:0] ring_size_i,
    input  logic         [      SEQ_W-1:0] ring_floor_i,
    input  logic                           stale_recent_i,
    input  logic         [   NUM_LEGS-1:0] holdoff_passed_i,
    input  logic         [RUN_COUNT_W-1:0] run_length_i,
    input  logic                           flow_held_i,
    output flow_state_t                    state_o,
    output outcome_e                       outcome_o,
    output logic                           claim_o,
    output logic         [      EXT_W-1:0] ext_base_o,
    output logic         [      REL_W-1:0] ext_rel_o,
    output logic                           resync_set_o,
    output logic         [   NUM_LEGS-1:0] seen_set_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Event decode
  // ===========================================================================

  logic is_packet;
  logic is_command;
  logic is_free;
  logic leg;
  logic other_leg;

  assign is_packet  = (event_i.kind == EV_PACKET);
  assign is_command = (event_i.kind == EV_COMMAND);
  assign is_free    = (event_i.kind == EV_FREE);
  assign leg        = event_i.leg;
  assign other_leg  = !event_i.leg;

  // The flow selects the state before this module, and the release moves
  // the base by free_next_i.
  logic unused_event;

  assign unused_event = ^{event_i.flow, event_i.free_ext};

  // ===========================================================================
  // Window position
  // ===========================================================================

  // All window tests work on the 16-bit distance from the base, so the
  // same-flow loop holds one 16-bit add and a few 16-bit compares.
  logic [SEQ_W-1:0] distance;
  logic [SEQ_W-1:0] prev_distance;
  logic [SEQ_W-1:0] late_limit;
  logic [SEQ_W-1:0] far_limit;
  logic             in_window;
  logic             late;
  logic             late_far;
  logic             too_far;
  logic             too_far_run;

  assign distance      = event_i.seq + state_i.offset_rel;
  assign prev_distance = event_i.seq + state_i.prev_rel;
  assign late_limit    = state_i.high_rel ^ 16'h8000;
  assign in_window     = (distance < ring_size_i);
  assign late          = !in_window && (distance >= late_limit);
  assign late_far      = late && (distance <= ring_floor_i);
  assign too_far       = !in_window && !late;

  // A too-far packet joins a run only when it lies N or more above H, so a
  // base held by a packet in the shaper starts no resync. far_limit needs
  // no wrap test because H is at most N - 1 above B.
  assign far_limit     = state_i.high_rel + ring_size_i;
  assign too_far_run   = too_far && (distance >= far_limit);

  // ===========================================================================
  // Source tests
  // ===========================================================================

  logic same_ssrc;
  logic prev_ssrc;
  logic prev_match;
  logic stale;

  assign same_ssrc = (event_i.ssrc == state_i.ssrc);
  assign prev_ssrc = (event_i.ssrc == state_i.prev_ssrc);
  assign prev_match = prev_ssrc || !state_i.prev_differs;

  // The previous SSRC is tested only when it differs from the current one,
  // and the sequence test only when it does not. After a new-SSRC resync
  // the sequence test would also catch new packets that land just below
  // the resync point.
  assign stale = state_i.prev_valid && stale_recent_i && prev_match
               && (state_i.prev_differs || (prev_distance >= ring_floor_i));

  // ===========================================================================
  // Resync run of this leg
  // ===========================================================================

  run_t                   run;
  logic                   run_same;
  logic                   run_extend;
  logic                   run_repeat;
  logic                   run_grows;
  logic                   candidate_late;
  logic [RUN_COUNT_W-1:0] count_new;
  logic [      SEQ_W-1:0] first_new;
  logic                   late_new;
  logic                   other_quiet;
  logic                   trigger;

  assign run            = state_i.run[leg];
  assign run_same       = (run.count != '0) && (event_i.ssrc == run.ssrc);
  assign run_extend     = run_same && (event_i.seq == run.next);
  assign run_repeat     = run_same && (SEQ_W'(event_i.seq + 1'b1) == run.next);
  assign run_grows      = (run.count < run_length_i);
  assign candidate_late = same_ssrc && late_far;

  // A run longer than K slides its first packet along, so the packet that
  // resyncs always lands K past the old highest.
  always_comb begin
    if (run_extend) begin
      count_new = run_grows ? run.count + 1'b1 : run.count;
      first_new = run_grows ? run.first : SEQ_W'(run.first + 1'b1);
      late_new  = run.late && candidate_late;
    end else begin
      count_new = RUN_COUNT_W'(1);
      first_new = event_i.seq;
      late_new  = candidate_late;
    end
  end

  assign other_quiet = !state_i.seen_valid[other_leg] || holdoff_passed_i[other_leg];
  assign trigger     = !run_repeat && (count_new >= run_length_i) && (!late_new || other_quiet);

  // ===========================================================================
  // Resync mapping
  // ===========================================================================

  logic [SEQ_W-1:0] high_resync;
  logic [SEQ_W-1:0] offset_resync;
  logic [SEQ_W-1:0] high_minus_seq;
  logic             resync_far;

  assign high_minus_seq = state_i.high_rel - event_i.seq;

  // The resync packet lands count_new past H. Each choice of count_new is
  // added in parallel, so the run compares only select among the sums.
  always_comb begin
    if (!run_extend) begin
      high_resync   = state_i.high_rel + 1'b1;
      offset_resync = high_minus_seq + 1'b1;
    end else if (run_grows) begin
      high_resync   = state_i.high_rel + SEQ_W'(run.count) + 1'b1;
      offset_resync = high_minus_seq + SEQ_W'(run.count) + 1'b1;
    end else begin
      high_resync   = state_i.high_rel + SEQ_W'(run.count);
      offset_resync = high_minus_seq + SEQ_W'(run.count);
    end
  end

  // A resync packet that lands at or past B + N restarts the flow at the
  // packet when the flow holds no slot. Otherwise it is dropped as too far,
  // and the new mapping stands with H unchanged.
  assign resync_far = (high_resync >= ring_size_i);

  // Restart window, with the packet at B so that O - B is -seq
  logic [EXT_W-1:0] restart_base;
  logic [SEQ_W-1:0] restart_offset;

  assign restart_base   = state_i.base + EXT_W'(high_resync);
  assign restart_offset = SEQ_W'(-event_i.seq);

  // ===========================================================================
  // Outcome
  // ===========================================================================

  logic candidate;

  assign candidate = !same_ssrc || late_far || too_far_run;

  always_comb begin
    outcome_o = OUT_NONE;
    if (is_packet) begin
      if (!event_i.hit) begin
        outcome_o = OUT_MISS;
      end else if (!state_i.enabled) begin
        outcome_o = OUT_DISABLED;
      end else if (!state_i.started) begin
        outcome_o = OUT_START;
      end else if (stale) begin
        outcome_o = OUT_STALE;
      end else if (candidate && trigger) begin
        if (!resync_far) begin
          outcome_o = OUT_RESYNC;
        end else begin
          outcome_o = flow_held_i ? OUT_RESYNC_FAR : OUT_RESTART;
        end
      end else if (!same_ssrc) begin
        outcome_o = OUT_NEW_SSRC;
      end else if (late) begin
        outcome_o = OUT_LATE;
      end else if (too_far) begin
        outcome_o = OUT_TOO_FAR;
      end else begin
        outcome_o = OUT_WINDOW;
      end
    end else if (is_command) begin
      outcome_o = OUT_COMMAND;
    end else if (is_free) begin
      outcome_o = OUT_FREE;
    end
  end

  assign claim_o = (outcome_o == OUT_START) || (outcome_o == OUT_WINDOW)
                 || (outcome_o == OUT_RESYNC) || (outcome_o == OUT_RESTART);

  // ===========================================================================
  // Next state
  // ===========================================================================

  logic        [SEQ_W-1:0] high_window;
  logic        [SEQ_W-1:0] free_delta;
  logic                    free_moves;
  logic        [EXT_W-1:0] base_minus_next;

  logic signed [SEQ_W-1:0] distance_signed;
  logic signed [SEQ_W-1:0] high_signed;

  assign distance_signed = distance;
  assign high_signed     = state_i.high_rel;
  assign high_window     = (distance_signed > high_signed) ? distance : state_i.high_rel;

  assign base_minus_next = state_i.base - free_next_i;
  assign free_moves      = event_i.free_advance && !event_i.free_word && base_minus_next[EXT_W-1];
  assign free_delta      = free_next_i[SEQ_W-1:0] - state_i.base[SEQ_W-1:0];

  always_comb begin
    state_o = state_i;
    unique case (outcome_o)
      OUT_START: begin
        state_o.started         = 1'b1;
        state_o.ssrc            = event_i.ssrc;
        state_o.base            = {{(EXT_W - SEQ_W) {event_i.seq[SEQ_W-1]}}, event_i.seq};
        state_o.offset_rel      = SEQ_W'(-event_i.seq);
        state_o.high_rel        = '0;
        state_o.run             = '0;
        state_o.seen_valid[leg] = 1'b1;
        state_o.seen_time[leg]  = event_i.stamp;
      end
      OUT_NEW_SSRC, OUT_LATE, OUT_TOO_FAR: begin
        if (candidate && !run_repeat) begin
          state_o.run[leg].ssrc  = event_i.ssrc;
          state_o.run[leg].first = first_new;
          state_o.run[leg].next  = SEQ_W'(event_i.seq + 1'b1);
          state_o.run[leg].count = count_new;
          state_o.run[leg].late  = late_new;
        end
      end
      OUT_WINDOW: begin
        state_o.high_rel        = high_window;
        state_o.run[leg]        = '0;
        state_o.seen_valid[leg] = 1'b1;
        state_o.seen_time[leg]  = event_i.stamp;
      end
      OUT_RESYNC, OUT_RESYNC_FAR, OUT_RESTART: begin
        state_o.prev_valid   = 1'b1;
        state_o.prev_differs = !same_ssrc;
        state_o.prev_ssrc    = state_i.ssrc;
        state_o.ssrc         = event_i.ssrc;
        state_o.prev_rel     = SEQ_W'(state_i.offset_rel - state_i.high_rel - 1'b1);
        state_o.offset_rel   = offset_resync;
        state_o.resync_time  = event_i.stamp;
        state_o.run          = '0;
        if (outcome_o == OUT_RESYNC) begin
          state_o.high_rel        = high_resync;
          state_o.seen_valid[leg] = 1'b1;
          state_o.seen_time[leg]  = event_i.stamp;
        end
        if (outcome_o == OUT_RESTART) begin
          state_o.base            = restart_base;
          state_o.offset_rel      = restart_offset;
          state_o.high_rel        = '0;
          state_o.seen_valid[leg] = 1'b1;
          state_o.seen_time[leg]  = event_i.stamp;
        end
      end
      OUT_COMMAND: begin
        if (event_i.cmd == FLOW_CMD_ENABLE) begin
          state_o         = '0;
          state_o.enabled = 1'b1;
        end else if (event_i.cmd == FLOW_CMD_DISABLE) begin
          state_o.enabled = 1'b0;
        end
      end
      OUT_FREE: begin
        if (free_moves) begin
          state_o.base       = free_next_i;
          state_o.offset_rel = SEQ_W'(state_i.offset_rel - free_delta);
          state_o.high_rel   = SEQ_W'(state_i.high_rel - free_delta);
        end
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Extended sequence and changed times
  // ===========================================================================

  always_comb begin
    ext_base_o = state_i.base;
    ext_rel_o  = {late, distance};
    if (outcome_o == OUT_START) begin
      ext_base_o = {{(EXT_W - SEQ_W) {event_i.seq[SEQ_W-1]}}, event_i.seq};
      ext_rel_o  = '0;
    end else if (outcome_o == OUT_RESTART) begin
      ext_base_o = restart_base;
      ext_rel_o  = '0;
    end else if ((outcome_o == OUT_RESYNC) || (outcome_o == OUT_RESYNC_FAR)) begin
      ext_rel_o = {1'b0, high_resync};
    end
  end

  assign resync_set_o = (outcome_o == OUT_RESYNC) || (outcome_o == OUT_RESYNC_FAR)
                      || (outcome_o == OUT_RESTART);

  always_comb begin
    seen_set_o = '0;
    if (claim_o) begin
      seen_set_o[leg] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef SPS_ASSERTIONS_ON
  logic [SEQ_W-1:0] high_before;
  logic [SEQ_W-1:0] high_after;
  logic [SEQ_W-1:0] offset_before;
  logic [SEQ_W-1:0] offset_after;
  logic             free_keeps_state;
  logic             claim_inside;

  assign high_before = state_i.base[SEQ_W-1:0] + state_i.high_rel;
  assign high_after = state_o.base[SEQ_W-1:0] + state_o.high_rel;
  assign offset_before = state_i.base[SEQ_W-1:0] + state_i.offset_rel;
  assign offset_after = state_o.base[SEQ_W-1:0] + state_o.offset_rel;
  assign free_keeps_state = (high_after == high_before) && (offset_after == offset_before)
                          && (state_o.prev_rel == state_i.prev_rel)
                          && (state_o.run == state_i.run) && (state_o.ssrc == state_i.ssrc);
  assign claim_inside = !ext_rel_o[REL_W-1] && (ext_rel_o[SEQ_W-1:0] < ring_size_i);
`endif

  `SPS_ASSERT(a_rules_outcome_kind,
              (outcome_o == OUT_NONE) == !(is_packet || is_command || is_free))
  `SPS_ASSERT(a_rules_window_onehot, is_packet |-> $onehot({in_window, late, too_far}))
  `SPS_ASSERT(a_rules_claim_live, claim_o |-> is_packet && event_i.hit && state_i.enabled)
  `SPS_ASSERT(a_rules_claim_in_window, claim_o && (outcome_o != OUT_START) |-> claim_inside)
  `SPS_ASSERT(a_rules_free_only_base, (outcome_o == OUT_FREE) |-> free_keeps_state)
  `SPS_ASSERT(a_rules_resync_maps_packet,
              resync_set_o |-> (SEQ_W'(event_i.seq + state_o.offset_rel) == ext_rel_o[SEQ_W-1:0]))
  `SPS_ASSERT(a_rules_resync_run, resync_set_o |-> candidate && (count_new >= run_length_i))
  `SPS_ASSERT(
      a_rules_run_length,
      is_packet && state_i.enabled |-> (run_length_i != '0) && (SEQ_W'(run_length_i) <= ring_size_i))
  `SPS_ASSERT(a_rules_far_run_above_high,
              resync_set_o && same_ssrc && !late |-> (distance >= far_limit))
  `SPS_ASSERT(a_rules_resync_lands,
              resync_set_o |-> (SEQ_W'(high_resync - state_i.high_rel) == SEQ_W'(count_new)))
  `SPS_ASSERT(a_rules_stale_recent,
              (outcome_o == OUT_STALE) |-> state_i.prev_valid && stale_recent_i)
  `SPS_ASSERT(a_rules_restart_empty, (outcome_o == OUT_RESTART) |-> !flow_held_i && resync_far)
  `SPS_ASSERT(a_rules_far_held, (outcome_o == OUT_RESYNC_FAR) |-> flow_held_i)
  `SPS_ASSERT(a_rules_restart_window,
              (outcome_o == OUT_RESTART) |-> (state_o.high_rel == '0)
                                          && (state_o.base == restart_base)
                                          && (restart_base - state_i.base >= EXT_W'(ring_size_i)))
  `SPS_COVER(c_rules_resync_far, outcome_o == OUT_RESYNC_FAR)
  `SPS_COVER(c_rules_restart, outcome_o == OUT_RESTART)
  `SPS_COVER(c_rules_restart_late_run, (outcome_o == OUT_RESTART) && same_ssrc && late)
  `SPS_COVER(c_rules_too_far_near_high, (outcome_o == OUT_TOO_FAR) && !too_far_run)
  `SPS_COVER(c_rules_stale_by_sequence,
             (outcome_o == OUT_STALE) && !state_i.prev_differs && !same_ssrc)
  `SPS_COVER(c_rules_free_moves, (outcome_o == OUT_FREE) && free_moves)

endmodule
