// =============================================================================
// sps_regulator.sv : GCRA regulator, regulator buffers and timers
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

  // Entries into the scheduler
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
  // Sizes and stage records
  // ===========================================================================

  // The event queue holds the releases, an enable and a disable of every flow
  localparam int unsigned ID_W        = $clog2(FLOWS);
  localparam int unsigned EVENT_DEPTH = (REG_PLACES + 2) * FLOWS;
  localparam int unsigned FREE_DEPTH  = FLOWS;

  // The place index and the held counts are one and two bits wide
  if (REG_PLACES != 2) begin : g_places
    $error("sps_regulator is built for two regulator places");
  end

  if (FLOWS > NUM_FLOWS) begin : g_flows
    $error("sps_regulator FLOWS must not exceed NUM_FLOWS");
  end

  typedef struct packed {
    event_e          kind;
    logic [ID_W-1:0] flow;
  } queued_t;

  // The keep and reset fields hold both outcomes of max{ADT, TDT} until the
  // choice (sel) can be applied without lengthening a compare.
  typedef struct packed {
    logic              valid;
    event_e            kind;
    logic [ID_W-1:0]   flow;
    logic [TIME_W-1:0] adt;
  } stage1_t;

  typedef struct packed {
    logic                     valid;
    event_e                   kind;
    logic [ID_W-1:0]          flow;
    logic [TIME_W-1:0]        adt;
    gcra_t                    gcra;
    buffer_t [REG_PLACES-1:0] places;
    sched_param_t             param;
    logic [PROD_W-1:0]        period;
    logic [PEAK_W-1:0]        peak;
  } stage2_t;

  typedef struct packed {
    logic                     valid;
    event_e                   kind;
    logic [ID_W-1:0]          flow;
    logic                     sel;
    logic [FIXED_W-1:0]       tdt_keep;
    logic [FIXED_W-1:0]       tdt_reset;
    stime_t                   floor_keep;
    stime_t                   floor_reset;
    stime_t                   b;
    logic [TIME_W-1:0]        ceil_tdt;
    logic [TIME_W-1:0]        earliest;
    buffer_t [REG_PLACES-1:0] places;
    sched_param_t             param;
  } stage3_t;

  typedef struct packed {
    logic                     valid;
    event_e                   kind;
    logic [ID_W-1:0]          flow;
    logic                     sel;
    stime_t                   a_keep;
    stime_t                   a_reset;
    stime_t                   b;
    logic [TIME_W-1:0]        due_keep;
    logic [TIME_W-1:0]        due_reset;
    logic [FIXED_W-1:0]       tdt_new;
    logic [TIME_W-1:0]        earliest;
    buffer_t [REG_PLACES-1:0] places;
    sched_param_t             param;
  } stage4_t;

  typedef struct packed {
    logic                     valid;
    event_e                   kind;
    logic [ID_W-1:0]          flow;
    logic                     sel;
    logic                     ge_keep;
    logic                     ge_reset;
    logic                     ge_b;
    logic [REG_PLACES-1:0]    ge_release;
    logic                     keep_over_b;
    logic                     reset_over_b;
    logic                     late_keep;
    logic                     late_reset;
    logic                     near_keep;
    logic                     near_reset;
    logic                     near_b;
    logic [REG_PLACES-1:0]    near_release;
    logic [TIME_W-1:0]        g_next;
    logic [TIME_W-1:0]        tdt_ceil;
    logic [IDD_W-1:0]         idd_keep;
    logic [IDD_W-1:0]         idd_reset;
    logic [DUE_W-1:0]         due_keep;
    logic [DUE_W-1:0]         due_reset;
    logic [DUE_W-1:0]         due_delta;
    logic [TIME_W-1:0]        entry_time;
    logic [FIXED_W-1:0]       tdt_new;
    logic [TIME_W-1:0]        earliest;
    buffer_t [REG_PLACES-1:0] places;
    sched_param_t             param;
  } stage5_t;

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
  queued_t         queue_event;

  assign init_addr   = init_addr_i[ID_W-1:0];
  assign arrive_flow = arrive_flow_i[ID_W-1:0];
  assign buffer_flow = buffer_flow_i[ID_W-1:0];
  assign param_flow  = param_flow_i[ID_W-1:0];
  assign depart_flow = depart_flow_i[ID_W-1:0];
  assign queue_event = '{kind: event_i.kind, flow: event_i.flow[ID_W-1:0]};

  stage1_t m1_q;
  stage2_t m2_q;
  stage3_t m3_q;
  stage4_t m4_q;
  stage5_t m5_q;

  // ===========================================================================
  // Flow memories
  // ===========================================================================

  logic                          issue_valid;
  event_e                        issue_kind;
  logic         [      ID_W-1:0] issue_flow;
  gcra_t                         gcra_rd;
  buffer_t      [REG_PLACES-1:0] buffer_rd;
  sched_param_t                  param_rd;
  logic                          gcra_wr_en;
  gcra_t                         gcra_wr_data;

  // Released packets are written to the places of a flow in turn and leave
  // them in the same order. Every event reads both places, and the decision
  // picks the older packet by the read place of its own cycle.
  logic         [     FLOWS-1:0] write_place_q;
  logic                          write_place;

  assign write_place = write_place_q[buffer_flow];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_place_q <= '0;
    end else if (buffer_valid_i) begin
      write_place_q[buffer_flow] <= !write_place;
    end
  end

  for (genvar place = 0; place < REG_PLACES; place++) begin : g_place
    sps_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH($bits(buffer_t))
    ) u_buffer_ram (
      .clk_i    (clk_i),
      .rd_en_i  (issue_valid),
      .rd_addr_i(issue_flow),
      .rd_data_o(buffer_rd[place]),
      .wr_en_i  (init_busy_i || (buffer_valid_i && (write_place == 1'(place)))),
      .wr_addr_i(init_busy_i ? init_addr : buffer_flow),
      .wr_data_i(init_busy_i ? '0 : buffer_i)
    );
  end

  sps_ram_1r1w #(
    .DEPTH(FLOWS),
    .WIDTH($bits(sched_param_t))
  ) u_param_ram (
    .clk_i    (clk_i),
    .rd_en_i  (issue_valid),
    .rd_addr_i(issue_flow),
    .rd_data_o(param_rd),
    .wr_en_i  (init_busy_i || param_valid_i),
    .wr_addr_i(init_busy_i ? init_addr : param_flow),
    .wr_data_i(init_busy_i ? '0 : param_i)
  );

  sps_ram_1r1w #(
    .DEPTH(FLOWS),
    .WIDTH($bits(gcra_t))
  ) u_gcra_ram (
    .clk_i    (clk_i),
    .rd_en_i  (issue_valid),
    .rd_addr_i(issue_flow),
    .rd_data_o(gcra_rd),
    .wr_en_i  (init_busy_i || gcra_wr_en),
    .wr_addr_i(init_busy_i ? init_addr : m5_q.flow),
    .wr_data_i(init_busy_i ? '0 : gcra_wr_data)
  );

  // ===========================================================================
  // Event issue
  // ===========================================================================

  // One event enters the flow pipeline per cycle: a departure first, then the
  // near timer, then the regulator timer, then the release and command queue.
  // An event may follow a departure of its flow closely. The departure's TDT
  // and G are forwarded to it in M1 to M4, and a GCRA write in the cycle of
  // its read is bypassed in M1.
  logic                                    queue_valid;
  queued_t                                 queue_head;
  logic                                    queue_ready;
  logic                                    queue_push_ready;
  logic        [$clog2(EVENT_DEPTH+1)-1:0] queue_count;
  logic                                    queue_pop;
  logic                                    near_issue;
  logic                                    timer_pop;

  sps_ram_fifo #(
    .DEPTH(EVENT_DEPTH),
    .WIDTH($bits(queued_t))
  ) u_event_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(event_valid_i),
    .push_data_i (queue_event),
    .push_ready_o(queue_push_ready),
    .pop_valid_o (queue_valid),
    .pop_data_o  (queue_head),
    .pop_ready_i (queue_ready),
    .count_o     (queue_count)
  );

  // Near timer and regulator timer, defined below
  logic              near_valid_q;
  logic [  ID_W-1:0] near_flow_q;
  logic              timer_min_valid;
  logic [  ID_W-1:0] timer_min_id;

  assign queue_pop = queue_valid && !depart_issue_i && !near_issue && !timer_pop;
  assign queue_ready = queue_pop;

  always_comb begin
    issue_valid = 1'b1;
    issue_kind  = EV_DEPART;
    issue_flow  = depart_flow;
    if (depart_issue_i) begin
      issue_kind = EV_DEPART;
      issue_flow = depart_flow;
    end else if (near_issue) begin
      issue_kind = EV_TIMER;
      issue_flow = near_flow_q;
    end else if (timer_pop) begin
      issue_kind = EV_TIMER;
      issue_flow = timer_min_id;
    end else if (queue_pop) begin
      issue_kind = queue_head.kind;
      issue_flow = queue_head.flow;
    end else begin
      issue_valid = 1'b0;
    end
  end

  // ===========================================================================
  // Departure feedback and eligibility
  // ===========================================================================

  // M2: TDT kept or reset to ADT, plus the period, and
  // B = ADT + ceil(L x rate_x) - LAMBDA. For other events B carries the stored
  // G, so one eligibility test serves all events.
  logic              m2_depart;
  logic [TIME_W-1:0] m2_tdt_int;
  logic [FRAC_W-1:0] m2_tdt_frac;

  assign m2_depart   = (m2_q.kind == EV_DEPART);
  assign m2_tdt_int  = m2_q.gcra.tdt[FIXED_W-1:FRAC_W];
  assign m2_tdt_frac = m2_q.gcra.tdt[FRAC_W-1:0];

  // M2 also forms floor(TDT - tau - LAMBDA) for both choices, so M3 only
  // rounds up: A = ceil(TDT - tau) - LAMBDA.
  sfixed_t m2_lower_keep;
  sfixed_t m2_lower_reset;
  sfixed_t m2_tau_lambda;

  stime_t  m2_peak;
  stime_t  m2_b;

  assign m2_peak = stime_t'($signed(m2_q.peak));
  assign m2_b = m2_depart ? stime_t'(m2_q.adt) + m2_peak : stime_t'(m2_q.gcra.earliest);

  assign m2_tau_lambda = sfixed_t'({m2_q.param.tau_lambda, FRAC_W'(0)});
  assign m2_lower_keep = sfixed_t'(m2_q.gcra.tdt) + sfixed_t'(m2_q.period) - m2_tau_lambda;
  assign m2_lower_reset = sfixed_t'({m2_q.adt, FRAC_W'(0)}) + sfixed_t'(m2_q.period)
                        - m2_tau_lambda;

  // M3: ceil(TDT) and A for both choices
  logic [TIME_W-1:0] m3_ceil_keep;
  logic [TIME_W-1:0] m3_ceil_reset;
  logic              m3_frac_keep;
  logic              m3_frac_reset;

  assign m3_frac_keep  = (m3_q.tdt_keep[FRAC_W-1:0] != '0);
  assign m3_frac_reset = (m3_q.tdt_reset[FRAC_W-1:0] != '0);
  assign m3_ceil_keep  = m3_q.tdt_keep[FIXED_W-1:FRAC_W] + TIME_W'(m3_frac_keep);
  assign m3_ceil_reset = m3_q.tdt_reset[FIXED_W-1:FRAC_W] + TIME_W'(m3_frac_reset);

  // M4: every comparison with now, for both choices of the TDT
  stime_t                  now_s;
  stime_t                  delta_s;
  stime_t                  due_reset_s;
  stime_t                  near_limit;
  logic   [REG_PLACES-1:0] ge_release;
  logic   [REG_PLACES-1:0] near_release;

  assign now_s       = stime_t'(now_i);
  assign delta_s     = stime_t'(m4_q.param.delta);
  assign due_reset_s = stime_t'(m4_q.due_reset);
  assign near_limit  = now_s + stime_t'(NEAR_NS);

  always_comb begin
    for (int unsigned place = 0; place < REG_PLACES; place++) begin
      ge_release[place]   = now_s >= stime_t'(m4_q.places[place].release_time);
      near_release[place] = stime_t'(m4_q.places[place].release_time) <= near_limit;
    end
  end

  // M4 also settles the G and ceil(TDT) that a departure leaves, so that M5
  // can forward them to the events of its flow behind it
  stime_t            m4_g_pick;
  logic [TIME_W-1:0] m4_g_next;
  logic [TIME_W-1:0] m4_tdt_ceil;

  always_comb begin
    if (m4_q.sel) begin
      m4_g_pick = (m4_q.a_reset >= m4_q.b) ? m4_q.a_reset : m4_q.b;
    end else begin
      m4_g_pick = (m4_q.a_keep >= m4_q.b) ? m4_q.a_keep : m4_q.b;
    end
    m4_g_next = (m4_g_pick < 0) ? '0 : TIME_W'(m4_g_pick);
  end

  assign m4_tdt_ceil = m4_q.sel ? m4_q.due_reset : m4_q.due_keep;

  // An event in M4 right behind a departure of its flow takes G and
  // ceil(TDT) from M5
  logic              follow_q;
  stime_t            m4_b;
  logic [TIME_W-1:0] m4_due;
  stime_t            m4_due_s;

  assign m4_b     = follow_q ? stime_t'(m5_q.g_next) : m4_q.b;
  assign m4_due   = follow_q ? m5_q.tdt_ceil : m4_q.due_keep;
  assign m4_due_s = stime_t'(m4_due);

  // Events behind a departure of their flow, and the GCRA write of the last
  // cycle for the bypass
  logic              m5_departs;
  logic              behind_m1;
  logic              behind_m2;
  logic              behind_m3;
  logic              gcra_last_valid_q;
  logic [  ID_W-1:0] gcra_last_flow_q;
  gcra_t             gcra_last_q;
  logic              gcra_bypass;

  assign m5_departs  = m5_q.valid && (m5_q.kind == EV_DEPART);
  assign behind_m1   = m5_departs && m1_q.valid && (m1_q.flow == m5_q.flow);
  assign behind_m2   = m5_departs && m2_q.valid && (m2_q.flow == m5_q.flow);
  assign behind_m3   = m5_departs && m3_q.valid && (m3_q.flow == m5_q.flow);
  assign gcra_bypass = gcra_last_valid_q && m1_q.valid && (m1_q.flow == gcra_last_flow_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_q          <= 1'b0;
      gcra_last_valid_q <= 1'b0;
      gcra_last_flow_q  <= '0;
      gcra_last_q       <= '0;
    end else begin
      follow_q          <= m4_q.valid && (m4_q.kind == EV_DEPART) && m3_q.valid
                        && (m3_q.flow == m4_q.flow);
      gcra_last_valid_q <= gcra_wr_en;
      gcra_last_flow_q  <= m5_q.flow;
      gcra_last_q       <= gcra_wr_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_q <= '0;
      m2_q <= '0;
      m3_q <= '0;
      m4_q <= '0;
      m5_q <= '0;
    end else begin
      m1_q <= '{valid: issue_valid, kind: issue_kind, flow : issue_flow, adt: depart_adt_i};

      m2_q <= '{
          valid: m1_q.valid,
          kind: m1_q.kind,
          flow : m1_q.flow,
          adt: m1_q.adt,
          gcra: gcra_rd,
          places: buffer_rd,
          param: param_rd,
          period: depart_period_i,
          peak: depart_peak_i
      };

      m3_q <= '{
          valid: m2_q.valid,
          kind: m2_q.kind,
          flow : m2_q.flow,
          sel: m2_depart && (m2_q.adt > m2_tdt_int),
          tdt_keep: m2_q.gcra.tdt + FIXED_W'(m2_q.period),
          tdt_reset: {m2_q.adt, FRAC_W'(0)} + FIXED_W'(m2_q.period),
          floor_keep: stime_t'(m2_lower_keep >>> FRAC_W),
          floor_reset: stime_t'(m2_lower_reset >>> FRAC_W),
          b: m2_b,
          ceil_tdt: m2_tdt_int + TIME_W'(m2_tdt_frac != '0),
          earliest: m2_q.gcra.earliest,
          places: m2_q.places,
          param: m2_q.param
      };

      m4_q <= '{
          valid: m3_q.valid,
          kind: m3_q.kind,
          flow : m3_q.flow,
          sel: m3_q.sel,
          a_keep: m3_q.floor_keep + stime_t'(m3_frac_keep),
          a_reset: m3_q.floor_reset + stime_t'(m3_frac_reset),
          b: m3_q.b,
          due_keep: (m3_q.kind == EV_DEPART) ? m3_ceil_keep : m3_q.ceil_tdt,
          due_reset: m3_ceil_reset,
          tdt_new: m3_q.sel ? m3_q.tdt_reset : m3_q.tdt_keep,
          earliest: m3_q.earliest,
          places: m3_q.places,
          param: m3_q.param
      };

      m5_q <= '{
          valid: m4_q.valid,
          kind: m4_q.kind,
          flow : m4_q.flow,
          sel: m4_q.sel,
          ge_keep: now_s >= m4_q.a_keep,
          ge_reset: now_s >= m4_q.a_reset,
          ge_b: now_s >= m4_b,
          ge_release: ge_release,
          keep_over_b: m4_q.a_keep >= m4_q.b,
          reset_over_b: m4_q.a_reset >= m4_q.b,
          late_keep: (m4_due_s - now_s - delta_s) > 0,
          late_reset: (due_reset_s - now_s - delta_s) > 0,
          near_keep: m4_q.a_keep <= near_limit,
          near_reset: m4_q.a_reset <= near_limit,
          near_b: m4_b <= near_limit,
          near_release: near_release,
          g_next: m4_g_next,
          tdt_ceil: m4_tdt_ceil,
          idd_keep: IDD_W'(m4_due - now_i),
          idd_reset: IDD_W'(m4_q.due_reset - now_i),
          due_keep: m4_due[DUE_W-1:0],
          due_reset: m4_q.due_reset[DUE_W-1:0],
          due_delta: now_i[DUE_W-1:0] + DUE_W'(m4_q.param.delta),
          entry_time: now_i,
          tdt_new: m4_q.tdt_new,
          earliest: follow_q ? m5_q.g_next : m4_q.earliest,
          places: m4_q.places,
          param: m4_q.param
      };

      // Forwarded state of a departure overrides the state read earlier
      if (behind_m1) begin
        m2_q.gcra <= '{tdt: m5_q.tdt_new, earliest: m5_q.g_next};
      end else if (gcra_bypass) begin
        m2_q.gcra <= gcra_last_q;
      end
      if (behind_m2) begin
        m3_q.b        <= stime_t'(m5_q.g_next);
        m3_q.ceil_tdt <= m5_q.tdt_ceil;
        m3_q.earliest <= m5_q.g_next;
      end
      if (behind_m3) begin
        m4_q.b        <= stime_t'(m5_q.g_next);
        m4_q.due_keep <= m5_q.tdt_ceil;
        m4_q.earliest <= m5_q.g_next;
      end
    end
  end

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

  assign m5_depart = m5_q.valid && (m5_q.kind == EV_DEPART);
  assign m5_release = m5_q.valid && (m5_q.kind == EV_RELEASE);
  assign m5_timer = m5_q.valid && (m5_q.kind == EV_TIMER);
  assign m5_enable = m5_q.valid && (m5_q.kind == EV_ENABLE);
  assign m5_disable = m5_q.valid && (m5_q.kind == EV_DISABLE);

  assign in_sched = in_sched_q[m5_q.flow];
  assign held = held_q[m5_q.flow];
  assign buffered = (held != '0);
  assign head_place = read_place_q[m5_q.flow];
  assign head = m5_q.places[head_place];
  assign behind = '{
          ext_seq: m5_q.places[!head_place].ext_seq,
          slot: m5_q.places[!head_place].slot
      };
  assign first = first_q[m5_q.flow];

  // G after a departure, else the stored G
  assign g_value = (m5_q.kind == EV_DEPART) ? m5_q.g_next : m5_q.earliest;

  always_comb begin
    if (m5_q.kind != EV_DEPART) begin
      g_passed  = m5_q.ge_b;
      wait_near = m5_q.near_b;
    end else if (m5_q.sel) begin
      g_passed  = m5_q.ge_reset && m5_q.ge_b;
      wait_near = m5_q.reset_over_b ? m5_q.near_reset : m5_q.near_b;
    end else begin
      g_passed  = m5_q.ge_keep && m5_q.ge_b;
      wait_near = m5_q.keep_over_b ? m5_q.near_keep : m5_q.near_b;
    end
    if (first || g_passed) begin
      wait_time = head.release_time;
      wait_near = m5_q.near_release[head_place];
    end else begin
      wait_time = g_value;
    end
  end

  // A release behind a waiting packet only takes its place in the buffer
  assign holds      = (m5_release && !buffered) || ((m5_depart || m5_timer) && buffered);
  assign room       = m5_depart || !in_sched;
  assign eligible   = m5_q.ge_release[head_place] && (first || g_passed);
  assign enter      = holds && room && eligible;
  assign wait_timer = holds && room && !eligible;
  assign discard    = m5_disable && buffered;

  // The initial due date is the larger of ceil(TDT) - ET and delta
  assign tdt_late   = !first && (m5_q.sel ? m5_q.late_reset : m5_q.late_keep);

  always_comb begin
    if (!tdt_late) begin
      idd = IDD_W'(m5_q.param.delta);
      due = m5_q.due_delta;
    end else if (m5_q.sel) begin
      idd = m5_q.idd_reset;
      due = m5_q.due_reset;
    end else begin
      idd = m5_q.idd_keep;
      due = m5_q.due_keep;
    end
  end

  assign gcra_wr_en = m5_depart || (enter && first);
  assign gcra_wr_data = m5_depart ?
      '{tdt: m5_q.tdt_new, earliest: g_value}
      : '{tdt: {m5_q.entry_time, FRAC_W'(0)}, earliest: m5_q.earliest};

  // A packet that enters on its own release was never counted as held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sched_q   <= '0;
      held_q       <= '0;
      read_place_q <= '0;
      first_q      <= '1;
    end else if (m5_q.valid) begin
      if (enter) begin
        in_sched_q[m5_q.flow]   <= 1'b1;
        held_q[m5_q.flow]       <= m5_release ? held : held - 1'b1;
        read_place_q[m5_q.flow] <= !head_place;
        first_q[m5_q.flow]      <= 1'b0;
      end else begin
        if (m5_depart) begin
          in_sched_q[m5_q.flow] <= 1'b0;
        end
        if (m5_release) begin
          held_q[m5_q.flow] <= held + 1'b1;
        end
        if (discard) begin
          held_q[m5_q.flow]       <= '0;
          read_place_q[m5_q.flow] <= head_place ^ held[0];
        end
        if (m5_enable) begin
          first_q[m5_q.flow] <= 1'b1;
        end
      end
    end
  end

  // Releases on their way from the input to the decision
  logic arrive_done;

  assign arrive_done = m5_release && !(arrive_valid_i && (arrive_flow == m5_q.flow));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      if (arrive_done) begin
        arrived_q[m5_q.flow] <= arrived_q[m5_q.flow] - 1'b1;
      end
      if (arrive_valid_i && !(m5_release && (arrive_flow == m5_q.flow))) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_o        <= 1'b0;
      entry_o              <= '0;
      credit_valid_o       <= 1'b0;
      credit_flow_o        <= '0;
      disable_done_valid_o <= 1'b0;
      disable_done_flow_o  <= '0;
    end else begin
      entry_valid_o <= enter;
      entry_o <= '{
          flow : FLOW_W'(m5_q.flow),
          class_two: m5_q.param.class_two,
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
      credit_valid_o <= enter;
      credit_flow_o <= FLOW_W'(m5_q.flow);
      disable_done_valid_o <= m5_disable;
      disable_done_flow_o <= FLOW_W'(m5_q.flow);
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
          flow : m5_q.flow,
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

  // A wait shorter than NEAR_NS goes to the near register, which fires
  // without the queue's latency; any other wait arms the flow's timer leaf.
  logic [     TIME_W-1:0] near_time_q;
  logic                   near_ready_q;
  logic                   near_load;
  logic                   timer_arm_q;
  logic [       ID_W-1:0] timer_arm_flow_q;
  logic [TIMER_KEY_W-1:0] timer_arm_key_q;
  logic                   timer_ready;
  logic                   timer_min_class;
  logic [TIMER_KEY_W-1:0] timer_min_key;
  logic                   timer_due_q;
  logic [       ID_W-1:0] timer_due_flow_q;
  logic [TIMER_KEY_W-1:0] timer_wait;
  logic [     TIME_W-1:0] near_wait;

  assign near_issue = near_ready_q && !depart_issue_i;
  assign near_load = wait_timer && wait_near && (!near_valid_q || near_issue);
  assign near_wait = near_time_q - now_i - TIME_W'(PREDICT_NS);
  assign timer_wait = timer_min_key - now_i[TIMER_KEY_W-1:0] - TIMER_KEY_W'(PREDICT_NS);
  assign timer_pop  = timer_due_q && timer_min_valid && (timer_min_id == timer_due_flow_q)
                   && !depart_issue_i && !near_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_valid_q     <= 1'b0;
      near_flow_q      <= '0;
      near_time_q      <= '0;
      near_ready_q     <= 1'b0;
      timer_arm_q      <= 1'b0;
      timer_arm_flow_q <= '0;
      timer_arm_key_q  <= '0;
      timer_due_q      <= 1'b0;
      timer_due_flow_q <= '0;
    end else begin
      if (near_load) begin
        near_valid_q <= 1'b1;
        near_flow_q  <= m5_q.flow;
        near_time_q  <= wait_time;
      end else if (near_issue) begin
        near_valid_q <= 1'b0;
      end
      near_ready_q <= near_valid_q && !near_issue && !near_load
                   && (near_wait[TIME_W-1] || (near_wait == '0));

      timer_arm_q <= wait_timer && !near_load;
      timer_arm_flow_q <= m5_q.flow;
      timer_arm_key_q <= wait_time[TIMER_KEY_W-1:0];

      timer_due_q      <= timer_min_valid && !timer_pop
                       && (timer_wait[TIMER_KEY_W-1] || (timer_wait == '0));
      timer_due_flow_q <= timer_min_id;
    end
  end

  sps_pqueue #(
    .LEAVES(FLOWS),
    .KEY_W (TIMER_KEY_W)
  ) u_timer (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .upd_valid_i(timer_arm_q),
    .upd_ready_o(timer_ready),
    .upd_id_i   (timer_arm_flow_q),
    .upd_set_i  (1'b1),
    .upd_class_i(1'b0),
    .upd_key_i  (timer_arm_key_q),
    .pop_i      (timer_pop),
    .min_valid_o(timer_min_valid),
    .min_id_o   (timer_min_id),
    .min_class_o(timer_min_class),
    .min_key_o  (timer_min_key),
    .init_done_o(timer_init_done_o)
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
        owed[m5_q.flow] = owed[m5_q.flow] - 3'd1;
      end
      if (discard) begin
        owed[m5_q.flow] = owed[m5_q.flow] - 3'(held);
      end
      if (arrive_valid_i) begin
        owed[arrive_flow] = owed[arrive_flow] + 3'd1;
      end
      owed_q <= owed;
      if (depart_issue_i) begin
        edd_shadow_q[depart_flow] <= 1'b0;
      end
      if (enter) begin
        edd_shadow_q[m5_q.flow] <= 1'b1;
      end
    end
  end

  `SPS_ASSERT(a_reg_one_in_sched, enter |-> !edd_shadow_q[m5_q.flow])
  `SPS_ASSERT(a_reg_depart_in_sched, depart_issue_i |-> edd_shadow_q[depart_flow])
  `SPS_ASSERT(a_reg_credit_owed, enter |-> owed_q[m5_q.flow] != 0)
  `SPS_ASSERT(a_reg_discard_owed, discard |-> owed_q[m5_q.flow] >= 3'(held))
  `SPS_ASSERT(a_reg_release_owed, arrive_valid_i |-> 32'(owed_q[arrive_flow]) < REG_PLACES)
  `SPS_ASSERT(a_reg_held_bound, m5_q.valid |-> 32'(held) <= REG_PLACES)
`endif

  // Each flow has at most its releases, an enable and a disable queued
  `SPS_ASSERT(a_reg_queue_room, event_valid_i |-> queue_push_ready)
  `SPS_ASSERT(a_reg_queue_bound, 32'(queue_count) <= EVENT_DEPTH)
  `SPS_ASSERT(a_reg_free_bound, 32'(discard_count) <= FREE_DEPTH)
  `SPS_ASSERT(a_reg_free_room, discard |-> discard_push_ready)
  `SPS_ASSERT(a_reg_timer_ready, timer_arm_q |-> timer_ready)
  `SPS_ASSERT(a_reg_timer_class, timer_min_valid |-> !timer_min_class)
  `SPS_ASSERT(a_reg_release_room, m5_release |-> 32'(held) < REG_PLACES)
  `SPS_ASSERT(a_reg_forward_m1, behind_m1 |-> m1_q.kind != EV_DEPART)
  `SPS_ASSERT(a_reg_forward_m2, behind_m2 |-> m2_q.kind != EV_DEPART)
  `SPS_ASSERT(a_reg_forward_m3, behind_m3 |-> m3_q.kind != EV_DEPART)
  `SPS_ASSERT(a_reg_forward_m4, follow_q |-> m4_q.kind != EV_DEPART)
  `SPS_ASSERT(a_reg_idd_range, enter && tdt_late |-> (idd <= m5_q.param.tau_lambda))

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
