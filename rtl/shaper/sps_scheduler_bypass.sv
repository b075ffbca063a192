// =============================================================================
// sps_scheduler_bypass.sv : bypass registers beside the EDD queue
// =============================================================================

module sps_scheduler_bypass
  import sps_pkg::*;
  import sps_shaper_pkg::*;
#(
  parameter  int unsigned FLOWS = NUM_FLOWS,
  localparam int unsigned ID_W  = $clog2(FLOWS)
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic [HOLD_W-1:0] now_i,
  input logic [STEP_W-1:0] now_step_i,

  // Entries in the cycle of the regulator's decision
  input  logic   admit_valid_i,
  input  entry_t admit_i,
  output logic   queue_o,

  // Root of the EDD queue in this cycle and in the next
  input logic                 root_valid_i,
  input logic [     ID_W-1:0] root_id_i,
  input logic                 root_class_i,
  input logic [EDD_KEY_W-1:0] root_key_i,
  input logic                 next_valid_i,
  input logic [     ID_W-1:0] next_id_i,
  input logic                 next_class_i,
  input logic [EDD_KEY_W-1:0] next_key_i,
  input logic                 pop_i,

  // Extraction; the record of a taken packet follows one cycle later
  output logic   [BYPASS_REGS-1:0] first_o,
  output logic                     guard_o,
  output logic   [       ID_W-1:0] first_flow_o,
  output logic   [      DUE_W-1:0] first_due_o,
  input  logic   [BYPASS_REGS-1:0] take_i,
  output sched_t                   record_o
);

  `include "sps_assert.svh"

  // A queue packet may leave QUEUE_CYCLES after the cycle it was written.
  // The wait count starts the cycle after that write and passes to a
  // register in the cycle after its load, so it starts two cycles short.
  localparam int unsigned QUEUE_CYCLES = 10;
  localparam int unsigned QUEUE_WAIT   = QUEUE_CYCLES - 2;
  localparam int unsigned WAIT_W       = 4;
  localparam int unsigned AHEADS       = 3;

  // ===========================================================================
  // Order and hold
  // ===========================================================================

  // Class, then the key serially as the EDD queue compares it, then the
  // lower flow, which is where the queue puts equal keys
  function automatic logic goes_before(input rank_t a, input rank_t b);
    logic [EDD_KEY_W-1:0] diff;
    diff = b.key - a.key;
    if (a.class_two != b.class_two) begin
      return !a.class_two;
    end
    if (a.key == b.key) begin
      return a.flow < b.flow;
    end
    return !diff[EDD_KEY_W-1];
  endfunction

  // now + ahead has reached G + LAMBDA_NS, serially in HOLD_W bits
  function automatic logic hold_ends(input logic [HOLD_W-1:0] now, input int unsigned ahead,
                                     input logic first, input logic [HOLD_W-1:0] g);
    logic [HOLD_W-1:0] margin;
    margin = now + HOLD_W'(ahead) - g - HOLD_W'(LAMBDA_NS);
    return first || !margin[HOLD_W-1];
  endfunction

  function automatic logic [AHEADS-1:0] hold_ends_ahead(input logic [HOLD_W-1:0] now,
                                                        input logic first,
                                                        input logic [HOLD_W-1:0] g);
    return {hold_ends(now, 3, first, g), hold_ends(now, 2, first, g), hold_ends(now, 0, first, g)};
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  // An admitted packet takes a free register, register 0 first, and enters
  // the queue when both hold a packet. A register taken in the cycle of an
  // admission is still busy for it.
  logic   [BYPASS_REGS-1:0]             valid_q;
  entry_t [BYPASS_REGS-1:0]             bypass_q;
  logic   [BYPASS_REGS-1:0]             load;
  logic   [BYPASS_REGS-1:0]             ahead_root_q;
  logic                                 ahead_other_q;
  logic   [BYPASS_REGS-1:0][AHEADS-1:0] reach_q;
  logic   [BYPASS_REGS-1:0][WAIT_W-1:0] wait_q;
  logic   [     WAIT_W-1:0]             queue_wait_q;
  logic   [BYPASS_REGS-1:0]             fresh_q;
  logic                                 root_change_q;
  logic                                 taken_index_q;

  assign load[0] = admit_valid_i && !valid_q[0];
  assign load[1] = admit_valid_i && valid_q[0] && !valid_q[1];
  assign queue_o = admit_valid_i && (&valid_q);

  // Next order and hold. A register that holds a packet is ordered against
  // the root of the next cycle. A packet loaded in this cycle arrives too
  // late for that and is ordered against the root of this cycle, which the
  // guard below covers. A free register takes the results of the admitted
  // packet whether it loads or not, which keeps the load out of the compares.
  rank_t                               admit_rank;
  rank_t                               root_rank;
  rank_t                               next_rank;
  rank_t [BYPASS_REGS-1:0]             rank;
  logic  [BYPASS_REGS-1:0]             admit_ahead_of;
  logic  [BYPASS_REGS-1:0]             stay_ahead_root;
  logic  [BYPASS_REGS-1:0][AHEADS-1:0] stay_reach;
  logic                                admit_ahead_root;
  logic  [     AHEADS-1:0]             admit_reach;
  logic                                stay_ahead_other;

  assign admit_rank = '{class_two: admit_i.class_two, key: admit_i.key, flow : admit_i.flow};
  assign root_rank  = '{class_two: root_class_i, key: root_key_i, flow : FLOW_W'(root_id_i)};
  assign next_rank  = '{class_two: next_class_i, key: next_key_i, flow : FLOW_W'(next_id_i)};

  assign admit_ahead_root = goes_before(admit_rank, root_rank);
  assign admit_reach      = hold_ends_ahead(now_i, admit_i.first, admit_i.g);
  assign stay_ahead_other = goes_before(rank[0], rank[1]);

  for (genvar r = 0; r < BYPASS_REGS; r++) begin : g_next
    assign rank[r]            = '{
        class_two: bypass_q[r].class_two,
        key: bypass_q[r].key,
        flow : bypass_q[r].flow
      };
    assign admit_ahead_of[r]  = goes_before(admit_rank, rank[r]);
    assign stay_ahead_root[r] = goes_before(rank[r], next_rank);
    assign stay_reach[r]      = hold_ends_ahead(now_i, bypass_q[r].first, bypass_q[r].g);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      bypass_q      <= '0;
      ahead_root_q  <= '0;
      ahead_other_q <= 1'b0;
      reach_q       <= '0;
      wait_q        <= '0;
    end else begin
      for (int unsigned r = 0; r < BYPASS_REGS; r++) begin
        if (load[r]) begin
          valid_q[r]  <= 1'b1;
          bypass_q[r] <= admit_i;
          wait_q[r]   <= queue_wait_q;
        end else begin
          if (take_i[r]) begin
            valid_q[r] <= 1'b0;
          end
          if (wait_q[r] != '0) begin
            wait_q[r] <= wait_q[r] - 1'b1;
          end
        end
        ahead_root_q[r] <= valid_q[r] ? stay_ahead_root[r] : admit_ahead_root;
        reach_q[r]      <= valid_q[r] ? stay_reach[r] : admit_reach;
      end

      if (!valid_q[0]) begin
        ahead_other_q <= admit_ahead_of[1];
      end else if (!valid_q[1]) begin
        ahead_other_q <= !admit_ahead_of[0];
      end else begin
        ahead_other_q <= stay_ahead_other;
      end
    end
  end

  // ===========================================================================
  // Queue wait and root guard
  // ===========================================================================

  // A register packet must not pass a packet that entered the queue before
  // it and is not shown yet. The count restarts at each queue entry and a
  // loading register takes it over, so the packet becomes a candidate ten
  // cycles after that queue entry at the earliest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wait_q <= '0;
    end else if (queue_o) begin
      queue_wait_q <= WAIT_W'(QUEUE_WAIT);
    end else if (queue_wait_q != '0) begin
      queue_wait_q <= queue_wait_q - 1'b1;
    end
  end

  // A packet in its first cycle in a register was ordered against the
  // previous root, so no extraction starts when the root has changed since
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q       <= '0;
      root_change_q <= 1'b0;
      taken_index_q <= 1'b0;
    end else begin
      fresh_q       <= load;
      root_change_q <= next_valid_i && !(root_valid_i && (next_id_i == root_id_i));
      taken_index_q <= take_i[1];
    end
  end

  assign guard_o = (|fresh_q) && root_change_q;

  // ===========================================================================
  // Candidates
  // ===========================================================================

  // The hold was compared against the previous now plus 0, 2 and 3 ns; the
  // step to this cycle's now picks the one that holds. A packet still held
  // or waiting for the queue is no candidate and blocks nothing.
  logic [BYPASS_REGS-1:0] hold_done;
  logic [BYPASS_REGS-1:0] candidate;

  for (genvar r = 0; r < BYPASS_REGS; r++) begin : g_candidate
    assign hold_done[r] = reach_q[r][0] || ((now_step_i >= STEP_W'(2)) && reach_q[r][1])
                       || ((now_step_i >= STEP_W'(3)) && reach_q[r][2]);
    assign candidate[r] = valid_q[r] && hold_done[r] && (wait_q[r] == '0);
  end

  assign first_o[0] = candidate[0] && (!root_valid_i || ahead_root_q[0])
                   && (!candidate[1] || ahead_other_q);
  assign first_o[1] = candidate[1] && (!root_valid_i || ahead_root_q[1])
                   && (!candidate[0] || !ahead_other_q);

  assign first_flow_o = first_o[1] ? bypass_q[1].flow[ID_W-1:0] : bypass_q[0].flow[ID_W-1:0];
  assign first_due_o  = first_o[1] ? bypass_q[1].key[EDD_KEY_W-1:IDD_W]
                                   : bypass_q[0].key[EDD_KEY_W-1:IDD_W];

  // A taken register is loaded again two cycles later at the earliest
  assign record_o = bypass_q[taken_index_q].packet;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef SPS_ASSERTIONS_ON
  // Cycles since the last queue entry, at the register's load and now, and
  // the root of the previous cycle
  localparam int unsigned SINCE_W = 4;

  logic [    SINCE_W-1:0]              since_queue_q;
  logic [BYPASS_REGS-1:0][SINCE_W-1:0] since_q;
  logic                                root_seen_q;
  logic [       ID_W-1:0]              root_seen_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_queue_q  <= '1;
      since_q        <= '1;
      root_seen_q    <= 1'b0;
      root_seen_id_q <= '0;
    end else begin
      if (queue_o) begin
        since_queue_q <= SINCE_W'(1);
      end else if (since_queue_q != '1) begin
        since_queue_q <= since_queue_q + 1'b1;
      end
      for (int unsigned r = 0; r < BYPASS_REGS; r++) begin
        if (load[r]) begin
          since_q[r] <= (since_queue_q == '1) ? since_queue_q : since_queue_q + 1'b1;
        end else if (since_q[r] != '1) begin
          since_q[r] <= since_q[r] + 1'b1;
        end
      end
      root_seen_q    <= root_valid_i;
      root_seen_id_q <= root_id_i;
    end
  end

  // Candidates by the datasheet's rule, with now of this cycle
  logic [BYPASS_REGS-1:0] exact;
  logic                   root_new;

  for (genvar r = 0; r < BYPASS_REGS; r++) begin : g_exact
    assign exact[r] = valid_q[r] && hold_ends(now_i, 0, bypass_q[r].first, bypass_q[r].g)
                   && (32'(since_q[r]) >= QUEUE_CYCLES);
  end

  assign root_new = root_valid_i && !(root_seen_q && (root_id_i == root_seen_id_q));

  `SPS_ASSERT(a_byp_flows, &valid_q |-> bypass_q[0].flow != bypass_q[1].flow)
  `SPS_ASSERT(a_byp_admit_alone,
              admit_valid_i |-> !(valid_q[0] && (bypass_q[0].flow == admit_i.flow))
                             && !(valid_q[1] && (bypass_q[1].flow == admit_i.flow)))
  `SPS_ASSERT(a_byp_one_first, $onehot0(first_o))
  `SPS_ASSERT(a_byp_one_take, $onehot0(take_i) && !(pop_i && (|take_i)))
  `SPS_ASSERT(a_byp_guard, (pop_i || (|take_i)) && (|fresh_q) |-> !root_new)
  `SPS_ASSERT(a_byp_root_stable,
              root_valid_i && root_seen_q && (root_id_i == root_seen_id_q)
              |-> $stable(root_key_i) && $stable(root_class_i))
  `SPS_ASSERT(a_byp_root_order,
              pop_i |-> !(exact[0] && goes_before(rank[0], root_rank))
                     && !(exact[1] && goes_before(rank[1], root_rank)))

  for (genvar r = 0; r < BYPASS_REGS; r++) begin : g_checks
    `SPS_ASSERT(a_byp_take_first, take_i[r] |-> first_o[r])
    `SPS_ASSERT(a_byp_take_hold,
                take_i[r] |-> hold_ends(now_i, 0, bypass_q[r].first, bypass_q[r].g))
    `SPS_ASSERT(a_byp_take_queue_wait, take_i[r] |-> 32'(since_q[r]) >= QUEUE_CYCLES)
    `SPS_ASSERT(a_byp_take_order,
                take_i[r] |-> (!root_valid_i || goes_before(rank[r], root_rank))
                           && (!exact[1-r] || goes_before(rank[r], rank[1-r])))
    `SPS_ASSERT(a_byp_candidate, candidate[r] |-> exact[r])
    `SPS_ASSERT(a_byp_candidate_exact,
                exact[r] && (now_step_i inside {STEP_W'(0), STEP_W'(2), STEP_W'(3)})
                |-> candidate[r])
    `SPS_ASSERT(a_byp_root_ahead,
                valid_q[r] && root_valid_i && !(fresh_q[r] && root_change_q)
                |-> ahead_root_q[r] == goes_before(rank[r], root_rank))

    // A held packet passed by the root, and one taken in the cycle its hold ends
    `SPS_COVER(c_byp_held_passed, pop_i && valid_q[r] && !hold_done[r] && ahead_root_q[r])
    `SPS_COVER(c_byp_hold_ends, take_i[r] && !reach_q[r][0])

    // A packet waiting for the queue passed by the root, and one taken as its wait ends
    `SPS_COVER(c_byp_wait_passed,
               pop_i && valid_q[r] && hold_done[r] && (wait_q[r] != '0) && ahead_root_q[r])
    `SPS_COVER(c_byp_wait_ends, take_i[r] && $past(valid_q[r] && (wait_q[r] == WAIT_W'(1))))
  end
`endif

  // Register cases
  `SPS_COVER(c_byp_take, |take_i)
  `SPS_COVER(c_byp_take_second, take_i[1] && valid_q[0])
  `SPS_COVER(c_byp_full, &valid_q)
  `SPS_COVER(c_byp_queue, queue_o)
  `SPS_COVER(c_byp_held_other, take_i[0] && valid_q[1] && !hold_done[1] && !ahead_other_q)

  // An extraction after a root change, and one blocked by the guard
  `SPS_COVER(c_byp_root_changed, (pop_i || (|take_i)) && (|valid_q) && root_change_q)
  `SPS_COVER(c_byp_guard, guard_o && (|first_o))

endmodule
