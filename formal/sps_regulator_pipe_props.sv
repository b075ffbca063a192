// =============================================================================
// sps_regulator_pipe_props.sv : formal harness of the regulator's GCRA state
// =============================================================================

module sps_regulator_pipe_props
  import sps_pkg::*;
  import sps_shaper_pkg::*;
#(
    parameter  int unsigned FLOWS = 2,
    localparam int unsigned ID_W  = $clog2(FLOWS)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic        [  TIME_W-1:0] now_i,
    input logic                       buffer_valid_i,
    input logic        [    ID_W-1:0] buffer_flow_i,
    input buffer_t                    buffer_i,
    input logic                       param_valid_i,
    input logic        [    ID_W-1:0] param_flow_i,
    input sched_param_t               param_i,
    input logic                       issue_valid_i,
    input logic        [         2:0] issue_kind_i,
    input logic        [    ID_W-1:0] issue_flow_i,
    input logic        [  TIME_W-1:0] depart_adt_i,
    input logic        [  PROD_W-1:0] depart_period_i,
    input logic        [  PEAK_W-1:0] depart_peak_i,
    input logic                       first_entry_i
);

  // ===========================================================================
  // Pipeline under test
  // ===========================================================================

  logic                          init_busy_q;
  logic         [      ID_W-1:0] init_addr_q;
  logic                          test_valid;
  event_e                        test_kind;
  logic         [      ID_W-1:0] test_flow;
  reg_test_t                     test;
  buffer_t      [REG_PLACES-1:0] test_places;
  sched_param_t                  test_param;

  sps_regulator_pipe #(
      .FLOWS(FLOWS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_i),
      .init_busy_i    (init_busy_q),
      .init_addr_i    (init_addr_q),
      .buffer_valid_i (buffer_valid_i),
      .buffer_flow_i  (buffer_flow_i),
      .buffer_i       (buffer_i),
      .param_valid_i  (param_valid_i),
      .param_flow_i   (param_flow_i),
      .param_i        (param_i),
      .issue_valid_i  (issue_valid_i),
      .issue_kind_i   (event_e'(issue_kind_i)),
      .issue_flow_i   (issue_flow_i),
      .depart_adt_i   (depart_adt_i),
      .depart_period_i(depart_period_i),
      .depart_peak_i  (depart_peak_i),
      .test_valid_o   (test_valid),
      .test_kind_o    (test_kind),
      .test_flow_o    (test_flow),
      .test_o         (test),
      .test_places_o  (test_places),
      .test_param_o   (test_param),
      .first_entry_i  (first_entry_i)
  );

  // Only the GCRA state is checked here
  logic unused_test;

  assign unused_test = ^{test, test_places, test_param};

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset in the first cycle only, then the initialization sweep of the
  // shaper, which writes every flow's GCRA state to zero
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == ID_W'(FLOWS - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // Events issued in the last five cycles, as the harness sees them. A
  // departure's period comes one cycle after its issue.
  localparam int unsigned STAGES = 5;

  logic [STAGES:1]             ev_valid_q;
  logic [STAGES:1][       2:0] ev_kind_q;
  logic [STAGES:1][  ID_W-1:0] ev_flow_q;
  logic [STAGES:1][TIME_W-1:0] ev_adt_q;
  logic [STAGES:2][PROD_W-1:0] ev_period_q;
  logic [  TIME_W-1:0]         now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q  <= '0;
      ev_kind_q   <= '0;
      ev_flow_q   <= '0;
      ev_adt_q    <= '0;
      ev_period_q <= '0;
      now_q       <= '0;
    end else begin
      ev_valid_q[1] <= issue_valid_i;
      ev_kind_q[1]  <= issue_kind_i;
      ev_flow_q[1]  <= issue_flow_i;
      ev_adt_q[1]   <= depart_adt_i;
      for (int unsigned s = 2; s <= STAGES; s++) begin
        ev_valid_q[s] <= ev_valid_q[s-1];
        ev_kind_q[s]  <= ev_kind_q[s-1];
        ev_flow_q[s]  <= ev_flow_q[s-1];
        ev_adt_q[s]   <= ev_adt_q[s-1];
      end
      ev_period_q[2] <= depart_period_i;
      for (int unsigned s = 3; s <= STAGES; s++) begin
        ev_period_q[s] <= ev_period_q[s-1];
      end
      now_q <= now_i;
    end
  end

  // A departure of the flow in stage s of the pipeline
  function automatic logic departs_in(input int unsigned s, input logic [ID_W-1:0] flow);
    departs_in = ev_valid_q[s] && (ev_kind_q[s] == 3'(EV_DEPART)) && (ev_flow_q[s] == flow);
  endfunction

  logic [ID_W-1:0] test_flow_seen;
  logic            depart_ahead;
  logic            depart_behind;

  assign test_flow_seen = ev_flow_q[STAGES];
  assign depart_ahead   = departs_in(1, issue_flow_i) || departs_in(2, issue_flow_i)
                       || departs_in(3, issue_flow_i) || departs_in(4, issue_flow_i);
  assign depart_behind  = departs_in(1, test_flow_seen) || departs_in(2, test_flow_seen)
                       || departs_in(3, test_flow_seen) || departs_in(4, test_flow_seen);

  // The scheduler extracts a flow no sooner than 15 cycles after its
  // previous extraction, so two departures of one flow are at least five
  // cycles apart. A first entry needs the flow out of the scheduler, so no
  // departure of its flow is on its way behind it.
  always_comb begin
    assume (rst_ni == !first_q);
    assume (!init_busy_q || !issue_valid_i);
    assume (issue_kind_i <= 3'(EV_DEPART));
    assume (!(issue_valid_i && (issue_kind_i == 3'(EV_DEPART)) && depart_ahead));
    assume (!first_entry_i || (ev_valid_q[STAGES] && (ev_kind_q[STAGES] != 3'(EV_DEPART))
                               && !depart_behind));
  end

  // ===========================================================================
  // Reference TDT
  // ===========================================================================

  // TDT of each flow with all 32 fraction bits, as the datasheet's recursion
  // gives it: TDT = max{ADT, TDT} + L x RATE_T at each departure, ET at the
  // first entry after ENABLE, zero after initialization
  logic [FIXED_W-1:0] ref_tdt_q[FLOWS];
  logic [FIXED_W-1:0] ref_old;
  logic [FIXED_W-1:0] ref_adt;
  logic [FIXED_W-1:0] ref_next;
  logic               depart5;

  assign depart5  = ev_valid_q[STAGES] && (ev_kind_q[STAGES] == 3'(EV_DEPART));
  assign ref_old  = ref_tdt_q[test_flow_seen];
  assign ref_adt  = {ev_adt_q[STAGES], FRAC_W'(0)};
  assign ref_next = ((ref_adt > ref_old) ? ref_adt : ref_old) + FIXED_W'(ev_period_q[STAGES]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned f = 0; f < FLOWS; f++) begin
        ref_tdt_q[f] <= '0;
      end
    end else if (depart5) begin
      ref_tdt_q[test_flow_seen] <= ref_next;
    end else if (first_entry_i) begin
      ref_tdt_q[test_flow_seen] <= {now_q, FRAC_W'(0)};
    end
  end

  // The TDT stored for each flow, and the TDT that a departure in M2 adds to
  logic [FIXED_W-1:0] stored_tdt[FLOWS];
  logic [FIXED_W-1:0] read_tdt;
  logic               read_depart;

  always_comb begin
    for (int unsigned f = 0; f < FLOWS; f++) begin
      stored_tdt[f] = u_dut.u_gcra_ram.g_flops.mem_q[f][$bits(gcra_t)-1:TIME_W];
    end
  end

  assign read_tdt    = u_dut.m2_q.gcra.tdt;
  assign read_depart = ev_valid_q[2] && (ev_kind_q[2] == 3'(EV_DEPART));

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // The test in M5 is the event issued five cycles before
  a_tdt_test_order : assert property (@(posedge clk_i)
    !rst_ni || ((test_valid == ev_valid_q[STAGES])
                && (!test_valid || ((3'(test_kind) == ev_kind_q[STAGES])
                                    && (test_flow == test_flow_seen)))));

  // Each departure writes TDT = max{ADT, TDT} + L x RATE_T, with the period's
  // 32 fraction bits and without truncation
  a_tdt_depart : assert property (@(posedge clk_i)
    !rst_ni || !depart5 || (u_dut.gcra_wr_en && (u_dut.gcra_wr_data.tdt == ref_next)));

  // The first entry after ENABLE writes TDT = ET
  a_tdt_first : assert property (@(posedge clk_i)
    !rst_ni || !first_entry_i || (u_dut.gcra_wr_en
                                  && (u_dut.gcra_wr_data.tdt == {now_q, FRAC_W'(0)})));

  // Nothing else writes the GCRA state once initialization is done
  a_tdt_no_other : assert property (@(posedge clk_i)
    !rst_ni || init_busy_q || !u_dut.gcra_wr_en || depart5 || first_entry_i);

  // A departure adds its period to the TDT last written for its flow, as
  // read, bypassed or forwarded, with nothing truncated in between
  a_tdt_read : assert property (@(posedge clk_i)
    !rst_ni || !read_depart || (read_tdt == ref_tdt_q[ev_flow_q[2]]));

  // The memory holds each flow's TDT once the sweep is done
  for (genvar f = 0; f < FLOWS; f++) begin : g_stored
    a_tdt_stored : assert property (@(posedge clk_i)
      !rst_ni || init_busy_q || (stored_tdt[f] == ref_tdt_q[f]));
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // A departure that carries a fraction, one that resets TDT to ADT, and a
  // departure issued in the cycle in which its flow's last one writes
  c_tdt_carry : cover property (@(posedge clk_i)
    rst_ni && depart5 && (ref_old >= ref_adt) && (ref_old[FRAC_W-1:0] != '0)
    && (ref_next[FRAC_W-1:0] < ref_old[FRAC_W-1:0]));
  c_tdt_reset : cover property (@(posedge clk_i)
    rst_ni && depart5 && (ref_adt > ref_old) && (ref_old != '0));
  c_tdt_bypass : cover property (@(posedge clk_i)
    rst_ni && depart5 && issue_valid_i && (issue_kind_i == 3'(EV_DEPART))
    && (issue_flow_i == test_flow_seen) && (ref_old != '0));

  // verilog_format: on

endmodule
