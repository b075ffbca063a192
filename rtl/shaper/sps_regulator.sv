// =============================================================================
// sps_regulator.sv : GCRA regulator, decision, entry and discards
// =============================================================================

module sps_regulator
  import sps_pkg::*;
  import sps_shaper_pkg::*;
#(
  parameter int unsigned FLOWS = NUM_FLOWS
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [TIME_W-1:0] now_i,
  input  logic              init_busy_i,
  input  logic [FLOW_W-1:0] init_addr_i,
  output logic              timer_init_done_o,

  // From the release stage
  input logic                      arrive_valid_i,
  input logic         [FLOW_W-1:0] arrive_flow_i,
  input logic                      buffer_valid_i,
  input logic         [FLOW_W-1:0] buffer_flow_i,
  input buffer_t                   buffer_i,
  input logic                      event_valid_i,
  input flow_event_t               event_i,
  input logic                      param_valid_i,
  input logic         [FLOW_W-1:0] param_flow_i,
  input sched_param_t              param_i,

  // Departures from the scheduler; period and peak follow one cycle later
  input logic              depart_issue_i,
  input logic [FLOW_W-1:0] depart_flow_i,
  input logic [TIME_W-1:0] depart_adt_i,
  input logic [PROD_W-1:0] depart_period_i,
  input logic [PEAK_W-1:0] depart_peak_i,

  // Entries into the scheduler: admit in the cycle of the decision, for the
  // bypass registers, and the same entry one cycle later
  output logic   admit_valid_o,
  output entry_t admit_o,
  output logic   entry_valid_o,
  output entry_t entry_o,

  output logic                  credit_valid_o,
  output logic  [   FLOW_W-1:0] credit_flow_o,
  output logic                  free_valid_o,
  output free_t                 free_o,
  input  logic                  free_ready_i,
  output logic  [NUM_FLOWS-1:0] holding_o,
  output logic                  disable_done_valid_o,
  output logic  [   FLOW_W-1:0] disable_done_flow_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Sizes and records
  // ===========================================================================

  localparam int unsigned ID_W       = $clog2(FLOWS);
  localparam int unsigned FREE_DEPTH = FLOWS;

  // The place index and the held counts are one and two bits wide
  if (REG_PLACES != 2) begin : g_places
    $error("sps_regulator is built for two regulator places");
  end

  if (FLOWS > NUM_FLOWS) begin : g_flows
    $error("sps_regulator FLOWS must not exceed NUM_FLOWS");
  end

  // Packets of a flow discarded together, the older one first
  typedef struct packed {
    logic [ID_W-1:0]            flow;
    logic                       both;
    slot_ref_t [REG_PLACES-1:0] packets;
  } discard_t;

  // ===========================================================================
  // Flow indices
  // ===========================================================================

  // A unit with fewer flows than the block reads the low bits of each index.
  // The initialization sweep still covers every flow of the block, so it
  // writes the low addresses more than once and its index is not checked.
  logic [ID_W-1:0] init_addr;
  logic [ID_W-1:0] arrive_flow;
  logic [ID_W-1:0] buffer_flow;
  logic [ID_W-1:0] param_flow;
  logic [ID_W-1:0] depart_flow;

  assign init_addr   = init_addr_i[ID_W-1:0];
  assign arrive_flow = arrive_flow_i[ID_W-1:0];
  assign buffer_flow = buffer_flow_i[ID_W-1:0];
  assign param_flow  = param_flow_i[ID_W-1:0];
  assign depart_flow = depart_flow_i[ID_W-1:0];

  // ===========================================================================
  // Event issue
  // ===========================================================================

  logic                  issue_valid;
  event_e                issue_kind;
  logic       [ID_W-1:0] issue_flow;
  logic                  near_issue;
  logic       [ID_W-1:0] near_flow;
  logic                  timer_pop;
  logic       [ID_W-1:0] timer_flow;

  sps_regulator_issue #(
    .FLOWS(FLOWS)
  ) u_issue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .event_valid_i (event_valid_i),
    .event_kind_i  (event_i.kind),
    .event_flow_i  (event_i.flow[ID_W-1:0]),
    .depart_issue_i(depart_issue_i),
    .depart_flow_i (depart_flow),
    .near_issue_i  (near_issue),
    .near_flow_i   (near_flow),
    .timer_pop_i   (timer_pop),
    .timer_flow_i  (timer_flow),
    .issue_valid_o (issue_valid),
    .issue_kind_o  (issue_kind),
    .issue_flow_o  (issue_flow)
  );

  // ===========================================================================
  // Flow memories, GCRA state and the test of each event
  // ===========================================================================

  logic                          m5_valid;
  event_e                        m5_kind;
  logic         [      ID_W-1:0] m5_flow;
  reg_test_t                     m5_test;
  buffer_t      [REG_PLACES-1:0] m5_places;
  sched_param_t                  m5_param;
  logic                          first_entry;

  sps_regulator_pipe #(
    .FLOWS(FLOWS)
  ) u_pipe (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .now_i          (now_i),
    .init_busy_i    (init_busy_i),
    .init_addr_i    (init_addr),
    .buffer_valid_i (buffer_valid_i),
    .buffer_flow_i  (buffer_flow),
    .buffer_i       (buffer_i),
    .param_valid_i  (param_valid_i),
    .param_flow_i   (param_flow),
    .param_i        (param_i),
    .issue_valid_i  (issue_valid),
    .issue_kind_i   (issue_kind),
    .issue_flow_i   (issue_flow),
    .depart_adt_i   (depart_adt_i),
    .depart_period_i(depart_period_i),
    .depart_peak_i  (depart_peak_i),
    .test_valid_o   (m5_valid),
    .test_kind_o    (m5_kind),
    .test_flow_o    (m5_flow),
    .test_o         (m5_test),
    .test_places_o  (m5_places),
    .test_param_o   (m5_param),
    .first_entry_i  (first_entry)
  );

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic      [    FLOWS-1:0]      in_sched_q;
  logic      [    FLOWS-1:0][1:0] held_q;
  logic      [    FLOWS-1:0]      read_place_q;
  logic      [    FLOWS-1:0]      first_q;
  logic      [    FLOWS-1:0][1:0] arrived_q;

  logic                           m5_depart;
  logic                           m5_release;
  logic                           m5_timer;
  logic                           m5_enable;
  logic                           m5_disable;
  logic                           in_sched;
  logic      [          1:0]      held;
  logic                           buffered;
  logic                           head_place;
  buffer_t                        head;
  slot_ref_t                      behind;
  logic                           first;
  logic                           holds;
  logic                           room;
  logic                           g_passed;
  logic                           eligible;
  logic                           enter;
  logic                           wait_timer;
  logic                           discard;
  logic      [   TIME_W-1:0]      g_value;
  logic      [   TIME_W-1:0]      wait_time;
  logic                           wait_near;
  logic                           tdt_late;
  logic      [    IDD_W-1:0]      idd;
  logic      [    DUE_W-1:0]      due;

  assign m5_depart = m5_valid && (m5_kind == EV_DEPART);
  assign m5_release = m5_valid && (m5_kind == EV_RELEASE);
  assign m5_timer = m5_valid && (m5_kind == EV_TIMER);
  assign m5_enable = m5_valid && (m5_kind == EV_ENABLE);
  assign m5_disable = m5_valid && (m5_kind == EV_DISABLE);

  assign in_sched = in_sched_q[m5_flow];
  assign held = held_q[m5_flow];
  assign buffered = (held != '0);
  assign head_place = read_place_q[m5_flow];
  assign head = m5_places[head_place];
  assign behind = '{
          ext_seq: m5_places[!head_place].ext_seq,
          slot: m5_places[!head_place].slot
      };
  assign first = first_q[m5_flow];

  // G after a departure, else the stored G
  assign g_value = (m5_kind == EV_DEPART) ? m5_test.g_next : m5_test.earliest;

  always_comb begin
    if (m5_kind != EV_DEPART) begin
      g_passed  = m5_test.ge_b;
      wait_near = m5_test.near_b;
    end else if (m5_test.sel) begin
      g_passed  = m5_test.ge_reset && m5_test.ge_b;
      wait_near = m5_test.reset_over_b ? m5_test.near_reset : m5_test.near_b;
    end else begin
      g_passed  = m5_test.ge_keep && m5_test.ge_b;
      wait_near = m5_test.keep_over_b ? m5_test.near_keep : m5_test.near_b;
    end
    if (first || g_passed) begin
      wait_time = head.release_time;
      wait_near = m5_test.near_release[head_place];
    end else begin
      wait_time = g_value;
    end
  end

  // A release behind a waiting packet only takes its place in the buffer
  assign holds      = (m5_release && !buffered) || ((m5_depart || m5_timer) && buffered);
  assign room       = m5_depart || !in_sched;
  assign eligible   = m5_test.ge_release[head_place] && (first || g_passed);
  assign enter      = holds && room && eligible;
  assign wait_timer = holds && room && !eligible;
  assign discard    = m5_disable && buffered;

  // The initial due date is the larger of ceil(TDT) - ET and delta
  assign tdt_late   = !first && (m5_test.sel ? m5_test.late_reset : m5_test.late_keep);

  always_comb begin
    if (!tdt_late) begin
      idd = IDD_W'(m5_param.delta);
      due = m5_test.due_delta;
    end else if (m5_test.sel) begin
      idd = m5_test.idd_reset;
      due = m5_test.due_reset;
    end else begin
      idd = m5_test.idd_keep;
      due = m5_test.due_keep;
    end
  end

  // The first entry after ENABLE sets TDT to ET in the pipeline's GCRA state
  assign first_entry = enter && first;

  // A packet that enters on its own release was never counted as held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sched_q   <= '0;
      held_q       <= '0;
      read_place_q <= '0;
      first_q      <= '1;
    end else if (m5_valid) begin
      if (enter) begin
        in_sched_q[m5_flow]   <= 1'b1;
        held_q[m5_flow]       <= m5_release ? held : held - 1'b1;
        read_place_q[m5_flow] <= !head_place;
        first_q[m5_flow]      <= 1'b0;
      end else begin
        if (m5_depart) begin
          in_sched_q[m5_flow] <= 1'b0;
        end
        if (m5_release) begin
          held_q[m5_flow] <= held + 1'b1;
        end
        if (discard) begin
          held_q[m5_flow]       <= '0;
          read_place_q[m5_flow] <= head_place ^ held[0];
        end
        if (m5_enable) begin
          first_q[m5_flow] <= 1'b1;
        end
      end
    end
  end

  // Releases on their way from the input to the decision
  logic arrive_done;

  assign arrive_done = m5_release && !(arrive_valid_i && (arrive_flow == m5_flow));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      if (arrive_done) begin
        arrived_q[m5_flow] <= arrived_q[m5_flow] - 1'b1;
      end
      if (arrive_valid_i && !(m5_release && (arrive_flow == m5_flow))) begin
        arrived_q[arrive_flow] <= arrived_q[arrive_flow] + 1'b1;
      end
    end
  end

  always_comb begin
    holding_o = '0;
    for (int unsigned f = 0; f < FLOWS; f++) begin
      holding_o[f] = (arrived_q[f] != '0) || (held_q[f] != '0) || in_sched_q[f];
    end
  end

  // ===========================================================================
  // Entry, credit and disable
  // ===========================================================================

  entry_t entry;

  assign entry = '{
      first: first,
      g: g_value[HOLD_W-1:0],
      flow : FLOW_W'(m5_flow),
      class_two: m5_param.class_two,
      key: {due, ~idd},
      packet: '{
        ext_seq: head.ext_seq,
        slot: head.slot,
        length: head.length,
        period: head.period,
        peak: head.peak,
        frame_len: head.frame_len
      }
    };

  assign admit_valid_o = enter;
  assign admit_o       = entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_o        <= 1'b0;
      entry_o              <= '0;
      credit_valid_o       <= 1'b0;
      credit_flow_o        <= '0;
      disable_done_valid_o <= 1'b0;
      disable_done_flow_o  <= '0;
    end else begin
      entry_valid_o        <= enter;
      entry_o              <= entry;
      credit_valid_o       <= enter;
      credit_flow_o        <= FLOW_W'(m5_flow);
      disable_done_valid_o <= m5_disable;
      disable_done_flow_o  <= FLOW_W'(m5_flow);
    end
  end

  // A disable queues the packets held by its flow as one entry, and the flow
  // cannot be enabled again until they have left, so the queue never fills.
  // The entry is popped after its last FREE.
  discard_t                            discard_data;
  discard_t                            discard_head;
  logic                                discard_push_ready;
  logic     [$clog2(FREE_DEPTH+1)-1:0] discard_count;
  logic                                discard_pop;
  logic                                second_q;

  assign discard_data = '{
          flow : m5_flow,
          both: (held == 2'd2),
          packets: '{behind, '{ext_seq: head.ext_seq, slot: head.slot}}
      };

  sps_ram_fifo #(
    .DEPTH(FREE_DEPTH),
    .WIDTH($bits(discard_t))
  ) u_free_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(discard),
    .push_data_i (discard_data),
    .push_ready_o(discard_push_ready),
    .pop_valid_o (free_valid_o),
    .pop_data_o  (discard_head),
    .pop_ready_i (discard_pop),
    .count_o     (discard_count)
  );

  assign discard_pop = free_ready_i && (!discard_head.both || second_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (free_valid_o && free_ready_i) begin
      second_q <= discard_head.both && !second_q;
    end
  end

  assign free_o = '{
          flow : FLOW_W'(discard_head.flow),
          ext_seq: discard_head.packets[second_q].ext_seq,
          slot: discard_head.packets[second_q].slot,
          word: 1'b0,
          mask: '0,
          advance: 1'b0
      };

  // ===========================================================================
  // Timers
  // ===========================================================================

  sps_regulator_timer #(
    .FLOWS(FLOWS)
  ) u_timer (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .now_i         (now_i),
    .init_done_o   (timer_init_done_o),
    .wait_valid_i  (wait_timer),
    .wait_flow_i   (m5_flow),
    .wait_time_i   (wait_time),
    .wait_near_i   (wait_near),
    .depart_issue_i(depart_issue_i),
    .near_issue_o  (near_issue),
    .near_flow_o   (near_flow),
    .timer_pop_o   (timer_pop),
    .timer_flow_o  (timer_flow)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef SPS_ASSERTIONS_ON
  // Shadows of EDD occupancy and of the credits owed for released packets
  logic [FLOWS-1:0]      edd_shadow_q;
  logic [FLOWS-1:0][2:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edd_shadow_q <= '0;
      owed_q       <= '0;
    end else begin
      logic [FLOWS-1:0][2:0] owed;
      owed = owed_q;
      if (enter) begin
        owed[m5_flow] = owed[m5_flow] - 3'd1;
      end
      if (discard) begin
        owed[m5_flow] = owed[m5_flow] - 3'(held);
      end
      if (arrive_valid_i) begin
        owed[arrive_flow] = owed[arrive_flow] + 3'd1;
      end
      owed_q <= owed;
      if (depart_issue_i) begin
        edd_shadow_q[depart_flow] <= 1'b0;
      end
      if (enter) begin
        edd_shadow_q[m5_flow] <= 1'b1;
      end
    end
  end

  `SPS_ASSERT(a_reg_one_in_sched, enter |-> !edd_shadow_q[m5_flow])
  `SPS_ASSERT(a_reg_depart_in_sched, depart_issue_i |-> edd_shadow_q[depart_flow])
  `SPS_ASSERT(a_reg_credit_owed, enter |-> owed_q[m5_flow] != 0)
  `SPS_ASSERT(a_reg_discard_owed, discard |-> owed_q[m5_flow] >= 3'(held))
  `SPS_ASSERT(a_reg_release_owed, arrive_valid_i |-> 32'(owed_q[arrive_flow]) < REG_PLACES)
  `SPS_ASSERT(a_reg_held_bound, m5_valid |-> 32'(held) <= REG_PLACES)
`endif

  `SPS_ASSERT(a_reg_free_bound, 32'(discard_count) <= FREE_DEPTH)
  `SPS_ASSERT(a_reg_free_room, discard |-> discard_push_ready)
  `SPS_ASSERT(a_reg_release_room, m5_release |-> 32'(held) < REG_PLACES)
  `SPS_ASSERT(a_reg_idd_range, enter && tdt_late |-> (idd <= m5_param.tau_lambda))

  // Flow indices within the unit's flows
  `SPS_ASSERT(a_reg_arrive_range, arrive_valid_i |-> 32'(arrive_flow_i) < FLOWS)
  `SPS_ASSERT(a_reg_buffer_range, buffer_valid_i |-> 32'(buffer_flow_i) < FLOWS)
  `SPS_ASSERT(a_reg_event_range, event_valid_i |-> 32'(event_i.flow) < FLOWS)
  `SPS_ASSERT(a_reg_param_range, param_valid_i |-> 32'(param_flow_i) < FLOWS)
  `SPS_ASSERT(a_reg_depart_range, depart_issue_i |-> 32'(depart_flow_i) < FLOWS)

  `SPS_ASSERT_HANDSHAKE(a_reg_free, free_valid_o, free_ready_i, free_o)
  `SPS_ASSERT_KNOWN(a_reg_credit_known, credit_valid_o)
  `SPS_ASSERT_KNOWN(a_reg_entry_known, entry_valid_o)
  `SPS_ASSERT_KNOWN(a_reg_free_known, free_valid_o)
  `SPS_ASSERT_KNOWN(a_reg_disable_known, disable_done_valid_o)

endmodule
