// =============================================================================
// sps_regulator_pipe_sva.sv : regulator GCRA state properties for simulation
// =============================================================================

module sps_regulator_pipe_sva
  import sps_pkg::*;
  import sps_shaper_pkg::*;
#(
    parameter  int unsigned FLOWS = NUM_FLOWS,
    localparam int unsigned ID_W  = $clog2(FLOWS)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [  TIME_W-1:0] now_i,
    input logic                init_busy_i,
    input logic                issue_valid_i,
    input event_e              issue_kind_i,
    input logic [    ID_W-1:0] issue_flow_i,
    input logic [  TIME_W-1:0] depart_adt_i,
    input logic [  PROD_W-1:0] depart_period_i,
    input logic                test_valid_o,
    input event_e              test_kind_o,
    input logic [    ID_W-1:0] test_flow_o,
    input logic                first_entry_i,
    input logic                gcra_wr_en,
    input gcra_t               gcra_wr_data,
    input logic [ FIXED_W-1:0] read_tdt_i
);

  // ===========================================================================
  // Events in the pipeline and reference TDT
  // ===========================================================================

  localparam int unsigned STAGES = 5;

  logic   [STAGES:1]             ev_valid_q;
  event_e [STAGES:1]             ev_kind_q;
  logic   [STAGES:1][  ID_W-1:0] ev_flow_q;
  logic   [STAGES:1][TIME_W-1:0] ev_adt_q;
  logic   [STAGES:2][PROD_W-1:0] ev_period_q;
  logic   [  TIME_W-1:0]         now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q  <= '0;
      ev_kind_q   <= {STAGES{EV_RELEASE}};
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

  function automatic logic departs_in(input int unsigned s, input logic [ID_W-1:0] flow);
    departs_in = ev_valid_q[s] && (ev_kind_q[s] == EV_DEPART) && (ev_flow_q[s] == flow);
  endfunction

  logic [ID_W-1:0] flow5;
  logic            depart_ahead;
  logic            depart_behind;
  logic            depart5;
  logic            read_depart;

  assign flow5         = ev_flow_q[STAGES];
  assign depart_ahead  = departs_in(1, issue_flow_i) || departs_in(2, issue_flow_i)
                      || departs_in(3, issue_flow_i) || departs_in(4, issue_flow_i);
  assign depart_behind = departs_in(1, flow5) || departs_in(2, flow5) || departs_in(3, flow5)
                      || departs_in(4, flow5);
  assign depart5       = ev_valid_q[STAGES] && (ev_kind_q[STAGES] == EV_DEPART);
  assign read_depart   = ev_valid_q[2] && (ev_kind_q[2] == EV_DEPART);

  logic [FIXED_W-1:0] ref_tdt_q[FLOWS];
  logic [FIXED_W-1:0] ref_old;
  logic [FIXED_W-1:0] ref_adt;
  logic [FIXED_W-1:0] ref_next;

  assign ref_old  = ref_tdt_q[flow5];
  assign ref_adt  = {ev_adt_q[STAGES], FRAC_W'(0)};
  assign ref_next = ((ref_adt > ref_old) ? ref_adt : ref_old) + FIXED_W'(ev_period_q[STAGES]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned f = 0; f < FLOWS; f++) begin
        ref_tdt_q[f] <= '0;
      end
    end else if (depart5) begin
      ref_tdt_q[flow5] <= ref_next;
    end else if (first_entry_i) begin
      ref_tdt_q[flow5] <= {now_q, FRAC_W'(0)};
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // The environment of the proof: departures of a flow at least five cycles
  // apart, and no departure of a flow behind its first entry
  a_tdt_depart_spacing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(issue_valid_i && (issue_kind_i == EV_DEPART) && depart_ahead));
  a_tdt_first_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !first_entry_i || (ev_valid_q[STAGES] && (ev_kind_q[STAGES] != EV_DEPART) && !depart_behind));

  a_tdt_test_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (test_valid_o == ev_valid_q[STAGES])
    && (!test_valid_o || ((test_kind_o == ev_kind_q[STAGES]) && (test_flow_o == flow5))));
  a_tdt_depart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    depart5 |-> gcra_wr_en && (gcra_wr_data.tdt == ref_next));
  a_tdt_first : assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_entry_i |-> gcra_wr_en && (gcra_wr_data.tdt == {now_q, FRAC_W'(0)}));
  a_tdt_no_other : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gcra_wr_en && !init_busy_i |-> depart5 || first_entry_i);
  a_tdt_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_depart |-> read_tdt_i == ref_tdt_q[ev_flow_q[2]]);

  // verilog_format: on

endmodule

bind sps_regulator_pipe sps_regulator_pipe_sva #(
    .FLOWS(FLOWS)
) u_regulator_pipe_sva (
    .*,
    .read_tdt_i(m2_q.gcra.tdt)
);
