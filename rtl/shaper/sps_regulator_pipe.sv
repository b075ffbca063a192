// =============================================================================
// sps_regulator_pipe.sv : regulator flow memories, GCRA state and flow tests
// =============================================================================

module sps_regulator_pipe
  import sps_pkg::*;
  import sps_shaper_pkg::*;
#(
  parameter  int unsigned FLOWS = NUM_FLOWS,
  localparam int unsigned ID_W  = $clog2(FLOWS)
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic [TIME_W-1:0] now_i,
  input logic              init_busy_i,
  input logic [  ID_W-1:0] init_addr_i,

  // Released packets and flow parameters
  input logic                    buffer_valid_i,
  input logic         [ID_W-1:0] buffer_flow_i,
  input buffer_t                 buffer_i,
  input logic                    param_valid_i,
  input logic         [ID_W-1:0] param_flow_i,
  input sched_param_t            param_i,

  // Event issued to the pipeline; a departure's ADT comes with it, and its
  // period and peak one cycle later
  input logic              issue_valid_i,
  input event_e            issue_kind_i,
  input logic [  ID_W-1:0] issue_flow_i,
  input logic [TIME_W-1:0] depart_adt_i,
  input logic [PROD_W-1:0] depart_period_i,
  input logic [PEAK_W-1:0] depart_peak_i,

  // Test of the event in M5, and the GCRA write of a first entry decided on it
  output logic                          test_valid_o,
  output event_e                        test_kind_o,
  output logic         [      ID_W-1:0] test_flow_o,
  output reg_test_t                     test_o,
  output buffer_t      [REG_PLACES-1:0] test_places_o,
  output sched_param_t                  test_param_o,
  input  logic                          first_entry_i
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Stage records
  // ===========================================================================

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
    reg_test_t                test;
    logic [TIME_W-1:0]        entry_time;
    logic [TIME_W-1:0]        tdt_ceil;
    logic [FIXED_W-1:0]       tdt_new;
    buffer_t [REG_PLACES-1:0] places;
    sched_param_t             param;
  } stage5_t;

  stage1_t m1_q;
  stage2_t m2_q;
  stage3_t m3_q;
  stage4_t m4_q;
  stage5_t m5_q;

  // ===========================================================================
  // Flow memories
  // ===========================================================================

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

  assign write_place = write_place_q[buffer_flow_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_place_q <= '0;
    end else if (buffer_valid_i) begin
      write_place_q[buffer_flow_i] <= !write_place;
    end
  end

  for (genvar place = 0; place < REG_PLACES; place++) begin : g_place
    sps_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH($bits(buffer_t))
    ) u_buffer_ram (
      .clk_i    (clk_i),
      .rd_en_i  (issue_valid_i),
      .rd_addr_i(issue_flow_i),
      .rd_data_o(buffer_rd[place]),
      .wr_en_i  (init_busy_i || (buffer_valid_i && (write_place == 1'(place)))),
      .wr_addr_i(init_busy_i ? init_addr_i : buffer_flow_i),
      .wr_data_i(init_busy_i ? '0 : buffer_i)
    );
  end

  sps_ram_1r1w #(
    .DEPTH(FLOWS),
    .WIDTH($bits(sched_param_t))
  ) u_param_ram (
    .clk_i    (clk_i),
    .rd_en_i  (issue_valid_i),
    .rd_addr_i(issue_flow_i),
    .rd_data_o(param_rd),
    .wr_en_i  (init_busy_i || param_valid_i),
    .wr_addr_i(init_busy_i ? init_addr_i : param_flow_i),
    .wr_data_i(init_busy_i ? '0 : param_i)
  );

  sps_ram_1r1w #(
    .DEPTH(FLOWS),
    .WIDTH($bits(gcra_t))
  ) u_gcra_ram (
    .clk_i    (clk_i),
    .rd_en_i  (issue_valid_i),
    .rd_addr_i(issue_flow_i),
    .rd_data_o(gcra_rd),
    .wr_en_i  (init_busy_i || gcra_wr_en),
    .wr_addr_i(init_busy_i ? init_addr_i : m5_q.flow),
    .wr_data_i(init_busy_i ? '0 : gcra_wr_data)
  );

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

  assign m4_b     = follow_q ? stime_t'(m5_q.test.g_next) : m4_q.b;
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
      m1_q <= '{valid: issue_valid_i, kind: issue_kind_i, flow : issue_flow_i, adt: depart_adt_i};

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
          test: '{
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
              idd_keep: IDD_W'(m4_due - now_i),
              idd_reset: IDD_W'(m4_q.due_reset - now_i),
              due_keep: m4_due[DUE_W-1:0],
              due_reset: m4_q.due_reset[DUE_W-1:0],
              due_delta: now_i[DUE_W-1:0] + DUE_W'(m4_q.param.delta),
              earliest: follow_q ? m5_q.test.g_next : m4_q.earliest
          },
          entry_time: now_i,
          tdt_ceil: m4_tdt_ceil,
          tdt_new: m4_q.tdt_new,
          places: m4_q.places,
          param: m4_q.param
      };

      // Forwarded state of a departure overrides the state read earlier
      if (behind_m1) begin
        m2_q.gcra <= '{tdt: m5_q.tdt_new, earliest: m5_q.test.g_next};
      end else if (gcra_bypass) begin
        m2_q.gcra <= gcra_last_q;
      end
      if (behind_m2) begin
        m3_q.b        <= stime_t'(m5_q.test.g_next);
        m3_q.ceil_tdt <= m5_q.tdt_ceil;
        m3_q.earliest <= m5_q.test.g_next;
      end
      if (behind_m3) begin
        m4_q.b        <= stime_t'(m5_q.test.g_next);
        m4_q.due_keep <= m5_q.tdt_ceil;
        m4_q.earliest <= m5_q.test.g_next;
      end
    end
  end

  // ===========================================================================
  // GCRA write and test
  // ===========================================================================

  // A departure writes its TDT and G. The first entry after ENABLE, decided
  // on this test, sets TDT to ET and keeps G.
  assign gcra_wr_en = m5_departs || first_entry_i;
  assign gcra_wr_data = m5_departs ?
      '{tdt: m5_q.tdt_new, earliest: m5_q.test.g_next}
      : '{tdt: {m5_q.entry_time, FRAC_W'(0)}, earliest: m5_q.test.earliest};

  assign test_valid_o  = m5_q.valid;
  assign test_kind_o   = m5_q.kind;
  assign test_flow_o   = m5_q.flow;
  assign test_o        = m5_q.test;
  assign test_places_o = m5_q.places;
  assign test_param_o  = m5_q.param;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_reg_forward_m1, behind_m1 |-> m1_q.kind != EV_DEPART)
  `SPS_ASSERT(a_reg_forward_m2, behind_m2 |-> m2_q.kind != EV_DEPART)
  `SPS_ASSERT(a_reg_forward_m3, behind_m3 |-> m3_q.kind != EV_DEPART)
  `SPS_ASSERT(a_reg_forward_m4, follow_q |-> m4_q.kind != EV_DEPART)
  `SPS_ASSERT(a_reg_first_entry, first_entry_i |-> m5_q.valid && (m5_q.kind != EV_DEPART))

endmodule
