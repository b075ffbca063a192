// =============================================================================
// sps_merge.sv : two-leg merge, event arbiter and decisions
// =============================================================================

module sps_merge
  import sps_pkg::*;
  import sps_merge_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [TIME_W-1:0] now_i,

    // Configuration
    input global_cfg_t               cfg_i,
    input logic                      param_valid_i,
    input logic         [FLOW_W-1:0] param_flow_i,
    input flow_params_t              param_i,

    // Lookup events
    input  logic      event_valid_i,
    input  lk_event_t event_i,
    output logic      event_ready_o,

    // Slot releases
    input  logic  free_egress_valid_i,
    input  free_t free_egress_i,
    output logic  free_egress_ready_o,
    input  logic  free_playout_valid_i,
    input  free_t free_playout_i,
    output logic  free_playout_ready_o,
    input  logic  free_shaper_valid_i,
    input  free_t free_shaper_i,
    output logic  free_shaper_ready_o,

    // Decisions to the buffer writer
    output logic      dec_valid_o,
    output decision_t dec_o,
    input  logic      dec_credit_i,

    // Counters and status
    output logic                         cnt_valid_o,
    output merge_count_t                 cnt_o,
    output logic         [NUM_FLOWS-1:0] claimed_o,
    output logic                         init_done_o
);

  `include "sps_assert.svh"

  localparam int unsigned NUM_FREE = 3;
  localparam int unsigned STATE_STAGE = 6;
  localparam int unsigned LAST_STAGE = 10;

  // Release fields needed up to the slot manager
  typedef struct packed {
    logic                      word;
    logic [SLOT_W-1:0]         slot;
    logic [SLOT_WORD_BITS-1:0] mask;
  } release_t;

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic              init_q;
  logic              init_done_q;
  logic [FLOW_W-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == '1) begin
        init_q      <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Decision credits
  // ===========================================================================

  logic [CREDIT_W-1:0] credit_q;
  logic                take_event;

  assign event_ready_o = init_done_q && (credit_q != '0);
  assign take_event    = event_valid_i && event_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(DEC_QUEUE_DEPTH);
    end else begin
      credit_q <= credit_q - CREDIT_W'(take_event) + CREDIT_W'(dec_credit_i);
    end
  end

  // ===========================================================================
  // Release arbiter
  // ===========================================================================

  // Releases take every cycle that admits no lookup event, round robin
  // among the egress, the playout and the shaper.
  logic  [NUM_FREE-1:0] free_valid;
  free_t [NUM_FREE-1:0] free_in;
  logic  [NUM_FREE-1:0] free_grant;
  logic  [NUM_FREE-1:0] free_ready;
  logic  [         1:0] rr_q;
  logic  [         1:0] rr_next;
  logic                 take_free;
  free_t                free_sel;

  assign free_valid = {free_shaper_valid_i, free_playout_valid_i, free_egress_valid_i};
  assign free_in    = {free_shaper_i, free_playout_i, free_egress_i};

  // The request vector is padded to four entries so that every index is in
  // range for synthesis.
  logic [3:0] request;
  logic [3:0] grant;
  logic       unused_grant;

  assign request      = {1'b0, free_valid};
  assign free_grant   = grant[NUM_FREE-1:0];
  assign unused_grant = grant[3];

  always_comb begin
    logic       found;
    logic [2:0] index;
    found   = 1'b0;
    grant   = '0;
    rr_next = rr_q;
    for (int k = 0; k < NUM_FREE; k++) begin
      index = {1'b0, rr_q} + 3'(k);
      if (index >= 3'(NUM_FREE)) begin
        index = index - 3'(NUM_FREE);
      end
      if (!found && request[index[1:0]]) begin
        found             = 1'b1;
        grant[index[1:0]] = 1'b1;
        rr_next           = (index == 3'(NUM_FREE - 1)) ? 2'd0 : index[1:0] + 2'd1;
      end
    end
  end

  assign free_ready           = (init_done_q && !take_event) ? free_grant : '0;
  assign free_egress_ready_o  = free_ready[0];
  assign free_playout_ready_o = free_ready[1];
  assign free_shaper_ready_o  = free_ready[2];
  assign take_free            = |(free_valid & free_ready);

  always_comb begin
    free_sel = '0;
    for (int i = 0; i < NUM_FREE; i++) begin
      if (free_grant[i]) begin
        free_sel = free_in[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (take_free) begin
      rr_q <= rr_next;
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  merge_event_t admit_event;
  carry_t       admit_carry;
  release_t     admit_release;

  always_comb begin
    admit_event       = '0;
    admit_carry       = '0;
    admit_release     = '0;
    admit_event.stamp = now_i;
    if (take_event) begin
      admit_event.stamp     = event_i.desc.arrival;
      admit_event.kind      = (event_i.kind == LK_COMMAND) ? EV_COMMAND : EV_PACKET;
      admit_event.hit       = event_i.hit;
      admit_event.flow      = event_i.flow;
      admit_event.leg       = event_i.desc.leg;
      admit_event.seq       = event_i.desc.seq;
      admit_event.ssrc      = event_i.desc.ssrc;
      admit_event.cmd       = event_i.cmd;
      admit_carry.buf_ptr   = event_i.desc.buf_ptr;
      admit_carry.length    = event_i.desc.length;
      admit_carry.timestamp = event_i.desc.timestamp;
      admit_carry.arrival   = event_i.desc.arrival;
    end else if (take_free) begin
      admit_event.kind         = EV_FREE;
      admit_event.flow         = free_sel.flow;
      admit_event.free_ext     = free_sel.ext_seq;
      admit_event.free_advance = free_sel.advance;
      admit_event.free_word    = free_sel.word;
      admit_release.word       = free_sel.word;
      admit_release.slot       = free_sel.slot;
      admit_release.mask       = free_sel.mask;
    end
    admit_carry.kind = admit_event.kind;
    admit_carry.cmd  = admit_event.cmd;
    admit_carry.hit  = admit_event.hit;
    admit_carry.leg  = admit_event.leg;
    admit_carry.flow = admit_event.flow;
  end

  // ===========================================================================
  // Carried fields
  // ===========================================================================

  logic         r1_valid_q;
  merge_event_t r1_event_q;

  carry_t       carry_q    [ 1:LAST_STAGE];
  release_t     release_q  [1:STATE_STAGE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_event_q <= '0;
      for (int s = 1; s <= LAST_STAGE; s++) begin
        carry_q[s] <= '0;
      end
      for (int s = 1; s <= STATE_STAGE; s++) begin
        release_q[s] <= '0;
      end
    end else begin
      r1_valid_q   <= take_event || take_free;
      r1_event_q   <= admit_event;
      carry_q[1]   <= admit_carry;
      release_q[1] <= admit_release;
      for (int s = 2; s <= LAST_STAGE; s++) begin
        carry_q[s] <= carry_q[s-1];
      end
      for (int s = 2; s <= STATE_STAGE; s++) begin
        release_q[s] <= release_q[s-1];
      end
    end
  end

  // ===========================================================================
  // Sequence state
  // ===========================================================================

  ring_t             param_ring;
  logic              state_valid;
  rules_out_t        state_out;
  logic [FLOW_W-1:0] probe_flow;
  logic              probe_held;

  assign param_ring.ring_base = param_i.ring_base;
  assign param_ring.ring_log  = param_i.ring_log;

  // Fields kept by other units
  logic unused_config;

  assign unused_config = ^{cfg_i, param_i};

  sps_merge_state u_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .resync_k_i    (cfg_i.resync_k),
      .stale_window_i(cfg_i.stale_window),
      .leg_holdoff_i (cfg_i.leg_holdoff),
      .param_valid_i (param_valid_i),
      .param_flow_i  (param_flow_i),
      .param_ring_i  (param_ring),
      .init_i        (init_q),
      .init_addr_i   (init_addr_q),
      .valid_i       (r1_valid_q),
      .event_i       (r1_event_q),
      .probe_flow_o  (probe_flow),
      .probe_held_i  (probe_held),
      .valid_o       (state_valid),
      .out_o         (state_out)
  );

  // ===========================================================================
  // Slot manager and leg order
  // ===========================================================================

  event_kind_e               kind6;
  flow_cmd_e                 cmd6;
  logic         [FLOW_W-1:0] flow6;
  logic                      leg6;
  release_t                  release6;
  outcome_e                  outcome6;
  slot_op_e                  slot_op;
  logic                      order_count;
  logic                      order_restart;
  logic                      order_clear;
  slot_result_t              slot_result;
  logic         [LOST_W-1:0] order_lost;
  logic                      order_out_of_order;

  assign kind6    = carry_q[STATE_STAGE].kind;
  assign cmd6     = carry_q[STATE_STAGE].cmd;
  assign flow6    = carry_q[STATE_STAGE].flow;
  assign leg6     = carry_q[STATE_STAGE].leg;
  assign release6 = release_q[STATE_STAGE];

  always_comb begin
    slot_op = SLOT_NONE;
    if (state_valid) begin
      if (state_out.claim) begin
        slot_op = SLOT_CLAIM;
      end else if (kind6 == EV_FREE) begin
        slot_op = release6.word ? SLOT_FREE_WORD : SLOT_FREE_ONE;
      end
    end
  end

  // Claims and late drops update the per-leg highest
  assign outcome6      = state_out.outcome;
  assign order_count   = state_valid && (state_out.claim || (outcome6 == OUT_LATE));
  assign order_restart = state_valid && ((outcome6 == OUT_RESYNC) || (outcome6 == OUT_RESYNC_FAR)
                                     || (outcome6 == OUT_RESTART));
  assign order_clear   = state_valid && (kind6 == EV_COMMAND) && (cmd6 == FLOW_CMD_ENABLE);

  sps_slot_manager u_slot_manager (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (init_q),
      .init_addr_i (init_addr_q),
      .op_i        (slot_op),
      .flow_i      (flow6),
      .ext_i       (state_out.ext),
      .ring_i      (state_out.ring),
      .free_slot_i (release6.slot),
      .free_mask_i (release6.mask),
      .result_o    (slot_result),
      .probe_flow_i(probe_flow),
      .probe_held_o(probe_held),
      .claimed_o   (claimed_o)
  );

  sps_merge_order u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (init_q),
      .init_addr_i   (init_addr_q),
      .count_i       (order_count),
      .restart_i     (order_restart),
      .clear_i       (order_clear),
      .flow_i        (flow6),
      .leg_i         (leg6),
      .ext_i         (state_out.ext),
      .lost_o        (order_lost),
      .out_of_order_o(order_out_of_order)
  );

  // ===========================================================================
  // Outcome carried to the decision
  // ===========================================================================

  logic                  out_valid_q    [STATE_STAGE+1:LAST_STAGE];
  outcome_e              outcome_q      [STATE_STAGE+1:LAST_STAGE];
  logic     [ EXT_W-1:0] ext_q          [STATE_STAGE+1:LAST_STAGE];
  logic     [LOST_W-1:0] lost_q;
  logic                  out_of_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = STATE_STAGE + 1; s <= LAST_STAGE; s++) begin
        out_valid_q[s] <= 1'b0;
        outcome_q[s]   <= OUT_NONE;
        ext_q[s]       <= '0;
      end
      lost_q         <= '0;
      out_of_order_q <= 1'b0;
    end else begin
      out_valid_q[STATE_STAGE+1] <= state_valid;
      outcome_q[STATE_STAGE+1]   <= state_out.outcome;
      ext_q[STATE_STAGE+1]       <= state_out.ext;
      for (int s = STATE_STAGE + 2; s <= LAST_STAGE; s++) begin
        out_valid_q[s] <= out_valid_q[s-1];
        outcome_q[s]   <= outcome_q[s-1];
        ext_q[s]       <= ext_q[s-1];
      end
      lost_q         <= order_lost;
      out_of_order_q <= order_out_of_order;
    end
  end

  // ===========================================================================
  // Decision and counts
  // ===========================================================================

  carry_t   carry10;
  outcome_e outcome10;
  logic     claims10;
  logic     ordered10;

  assign carry10 = carry_q[LAST_STAGE];
  assign outcome10 = outcome_q[LAST_STAGE];
  assign claims10  = (outcome10 == OUT_START) || (outcome10 == OUT_WINDOW)
                   || (outcome10 == OUT_RESYNC) || (outcome10 == OUT_RESTART);
  assign ordered10 = claims10 || (outcome10 == OUT_LATE);

  assign dec_valid_o = out_valid_q[LAST_STAGE]
                     && ((carry10.kind == EV_PACKET) || (carry10.kind == EV_COMMAND));

  always_comb begin
    dec_o = '0;
    dec_o.kind      = (carry10.kind == EV_COMMAND) ? DEC_COMMAND
                    : slot_result.accepted ? DEC_ACCEPT : DEC_DROP;
    dec_o.cmd = (carry10.kind == EV_COMMAND) ? carry10.cmd : FLOW_CMD_NONE;
    dec_o.leg = carry10.leg;
    dec_o.buf_ptr = carry10.buf_ptr;
    dec_o.length = carry10.length;
    dec_o.flow = carry10.flow;
    dec_o.ext_seq = ext_q[LAST_STAGE];
    dec_o.slot = slot_result.slot;
    dec_o.timestamp = carry10.timestamp;
    dec_o.arrival = carry10.arrival;
    dec_o.start = slot_result.accepted && ((outcome10 == OUT_START) || (outcome10 == OUT_RESTART));
    dec_o.resync = slot_result.accepted && ((outcome10 == OUT_RESYNC) || (outcome10 == OUT_RESTART));
  end

  assign cnt_valid_o = out_valid_q[LAST_STAGE] && (carry10.kind == EV_PACKET);

  always_comb begin
    cnt_o              = '0;
    cnt_o.flow         = carry10.flow;
    cnt_o.leg          = carry10.leg;
    cnt_o.received     = carry10.hit && (outcome10 != OUT_DISABLED);
    cnt_o.accepted     = claims10 && slot_result.accepted;
    cnt_o.duplicate    = claims10 && slot_result.duplicate;
    cnt_o.overrun      = claims10 && slot_result.overrun;
    cnt_o.late         = (outcome10 == OUT_LATE);
    cnt_o.too_far      = (outcome10 == OUT_TOO_FAR) || (outcome10 == OUT_RESYNC_FAR);
    cnt_o.stale        = (outcome10 == OUT_STALE);
    cnt_o.out_of_order = ordered10 && out_of_order_q;
    cnt_o.lost         = ordered10 ? lost_q : '0;
    cnt_o.resync       = (outcome10 == OUT_RESYNC) || (outcome10 == OUT_RESYNC_FAR)
                       || (outcome10 == OUT_RESTART);
    cnt_o.disabled     = (outcome10 == OUT_DISABLED);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT_HANDSHAKE(a_event, event_valid_i, event_ready_o, event_i)
  `SPS_ASSERT_HANDSHAKE(a_free_egress, free_egress_valid_i, free_egress_ready_o, free_egress_i)
  `SPS_ASSERT_HANDSHAKE(a_free_playout, free_playout_valid_i, free_playout_ready_o, free_playout_i)
  `SPS_ASSERT_HANDSHAKE(a_free_shaper, free_shaper_valid_i, free_shaper_ready_o, free_shaper_i)
  `SPS_ASSERT(a_credit_range, credit_q <= CREDIT_W'(DEC_QUEUE_DEPTH))
  `SPS_ASSERT(a_credit_return,
              dec_credit_i |-> (credit_q != CREDIT_W'(DEC_QUEUE_DEPTH)) || take_event)
  `SPS_ASSERT(a_one_admission, $onehot0({take_event, free_valid & free_ready}))
  `SPS_ASSERT(a_nothing_before_init, !init_done_q |-> !event_ready_o && (free_ready == '0))
  `SPS_ASSERT(a_count_with_packet, cnt_valid_o |-> dec_valid_o && (dec_o.kind != DEC_COMMAND))
  `SPS_ASSERT(a_command_kind,
              dec_valid_o && (carry10.kind == EV_COMMAND) |-> (outcome10 == OUT_COMMAND))
  `SPS_ASSERT_KNOWN(a_event_ready_known, event_ready_o)
  `SPS_ASSERT_KNOWN(a_free_ready_known, free_ready)
  `SPS_ASSERT_KNOWN(a_dec_valid_known, dec_valid_o)
  `SPS_ASSERT_KNOWN(a_cnt_valid_known, cnt_valid_o)
  `SPS_ASSERT_KNOWN(a_dec_known, dec_valid_o ? dec_o : '0)
  `SPS_COVER(c_credit_empty, event_valid_i && (credit_q == '0))
  `SPS_COVER(c_free_waits, (free_valid != '0) && take_event)
  `SPS_COVER(c_free_contend, free_valid == '1)
  `SPS_ASSERT(a_playout_free_holds_base, free_playout_valid_i |-> !free_playout_i.advance)
  `SPS_ASSERT(a_shaper_free_holds_base, free_shaper_valid_i |-> !free_shaper_i.advance)
  `SPS_ASSERT(a_free_granted, init_done_q && !take_event && (free_valid != '0) |-> take_free)
  `SPS_ASSERT(a_rr_range, rr_q < 2'(NUM_FREE))

`ifdef SPS_ASSERTIONS_ON
  // Every admitted lookup event leaves as exactly one decision, in order
  // and after a fixed latency.
  logic [LAST_STAGE-1:0] admitted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted_q <= '0;
    end else begin
      admitted_q <= {admitted_q[LAST_STAGE-2:0], take_event};
    end
  end

  `SPS_ASSERT(a_one_decision, dec_valid_o == admitted_q[LAST_STAGE-1])

  // Slot ops of the last cycles, kept apart from the slot manager. The
  // rules decided a restart two cycles before stage 6, when the ops of the
  // seven events ahead had not yet been counted.
  localparam int unsigned HELD_SPAN = 7;

  logic [HELD_SPAN:1]             op_history_q;
  logic [HELD_SPAN:1][FLOW_W-1:0] op_flow_history_q;
  logic                           restart6;
  logic                           restart_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_history_q      <= '0;
      op_flow_history_q <= '0;
    end else begin
      op_history_q      <= {op_history_q[HELD_SPAN-1:1], slot_op != SLOT_NONE};
      op_flow_history_q <= {op_flow_history_q[HELD_SPAN-1:1], flow6};
    end
  end

  always_comb begin
    restart_in_flight = 1'b0;
    for (int d = 1; d <= HELD_SPAN; d++) begin
      if (op_history_q[d] && (op_flow_history_q[d] == flow6)) begin
        restart_in_flight = 1'b1;
      end
    end
  end

  assign restart6 = state_valid && (outcome6 == OUT_RESTART);

  `SPS_ASSERT(a_restart_empty_flow, restart6 |-> !claimed_o[flow6] && !restart_in_flight)
  `SPS_ASSERT(a_restart_claims, restart6 |-> (slot_op == SLOT_CLAIM))
  `SPS_ASSERT(a_restart_accepted,
              out_valid_q[LAST_STAGE] && (outcome10 == OUT_RESTART) |-> slot_result.accepted)
  `SPS_ASSERT(a_restart_flags, dec_valid_o && (outcome10 == OUT_RESTART)
                               |-> dec_o.start && dec_o.resync && (dec_o.kind == DEC_ACCEPT))
  `SPS_COVER(c_restart, dec_valid_o && (outcome10 == OUT_RESTART))
  `SPS_COVER(c_restart_held, dec_valid_o && (outcome10 == OUT_RESYNC_FAR))
`endif

endmodule
