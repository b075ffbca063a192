// =============================================================================
// sps_regulator_timer.sv : regulator near register and timer queue
// =============================================================================

module sps_regulator_timer
  import sps_pkg::*;
  import sps_shaper_pkg::*;
#(
  parameter  int unsigned FLOWS = NUM_FLOWS,
  localparam int unsigned ID_W  = $clog2(FLOWS)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [TIME_W-1:0] now_i,
  output logic              init_done_o,

  // A test that found its flow's packet not yet eligible
  input logic              wait_valid_i,
  input logic [  ID_W-1:0] wait_flow_i,
  input logic [TIME_W-1:0] wait_time_i,
  input logic              wait_near_i,

  // The departure test takes its cycle first
  input logic depart_issue_i,

  // Entries of waiting flows, the near register first
  output logic            near_issue_o,
  output logic [ID_W-1:0] near_flow_o,
  output logic            timer_pop_o,
  output logic [ID_W-1:0] timer_flow_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Near register
  // ===========================================================================

  // A wait shorter than NEAR_NS goes to the near register, which fires
  // without the queue's latency; any other wait arms the flow's timer leaf.
  logic                   near_valid_q;
  logic [       ID_W-1:0] near_flow_q;
  logic [     TIME_W-1:0] near_time_q;
  logic                   near_ready_q;
  logic                   near_load;
  logic [     TIME_W-1:0] near_wait;

  assign near_issue_o = near_ready_q && !depart_issue_i;
  assign near_flow_o  = near_flow_q;
  assign near_load    = wait_valid_i && wait_near_i && (!near_valid_q || near_issue_o);
  assign near_wait    = near_time_q - now_i - TIME_W'(PREDICT_NS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_valid_q <= 1'b0;
      near_flow_q  <= '0;
      near_time_q  <= '0;
      near_ready_q <= 1'b0;
    end else begin
      if (near_load) begin
        near_valid_q <= 1'b1;
        near_flow_q  <= wait_flow_i;
        near_time_q  <= wait_time_i;
      end else if (near_issue_o) begin
        near_valid_q <= 1'b0;
      end
      near_ready_q <= near_valid_q && !near_issue_o && !near_load
                   && (near_wait[TIME_W-1] || (near_wait == '0));
    end
  end

  // ===========================================================================
  // Timer queue
  // ===========================================================================

  logic                   timer_arm_q;
  logic [       ID_W-1:0] timer_arm_flow_q;
  logic [TIMER_KEY_W-1:0] timer_arm_key_q;
  logic                   timer_ready;
  logic                   timer_min_valid;
  logic [       ID_W-1:0] timer_min_id;
  logic                   timer_min_class;
  logic [TIMER_KEY_W-1:0] timer_min_key;
  logic                   timer_due_q;
  logic [       ID_W-1:0] timer_due_flow_q;
  logic [TIMER_KEY_W-1:0] timer_wait;

  assign timer_wait   = timer_min_key - now_i[TIMER_KEY_W-1:0] - TIMER_KEY_W'(PREDICT_NS);
  assign timer_pop_o  = timer_due_q && timer_min_valid && (timer_min_id == timer_due_flow_q)
                     && !depart_issue_i && !near_issue_o;
  assign timer_flow_o = timer_min_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_arm_q      <= 1'b0;
      timer_arm_flow_q <= '0;
      timer_arm_key_q  <= '0;
      timer_due_q      <= 1'b0;
      timer_due_flow_q <= '0;
    end else begin
      timer_arm_q      <= wait_valid_i && !near_load;
      timer_arm_flow_q <= wait_flow_i;
      timer_arm_key_q  <= wait_time_i[TIMER_KEY_W-1:0];

      timer_due_q      <= timer_min_valid && !timer_pop_o
                       && (timer_wait[TIMER_KEY_W-1] || (timer_wait == '0));
      timer_due_flow_q <= timer_min_id;
    end
  end

  sps_pqueue #(
    .LEAVES(FLOWS),
    .KEY_W (TIMER_KEY_W)
  ) u_timer (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .upd_valid_i (timer_arm_q),
    .upd_ready_o (timer_ready),
    .upd_id_i    (timer_arm_flow_q),
    .upd_set_i   (1'b1),
    .upd_class_i (1'b0),
    .upd_key_i   (timer_arm_key_q),
    .pop_i       (timer_pop_o),
    .min_valid_o (timer_min_valid),
    .min_id_o    (timer_min_id),
    .min_class_o (timer_min_class),
    .min_key_o   (timer_min_key),
    /* verilator lint_off PINCONNECTEMPTY */
    .next_valid_o(),
    .next_id_o   (),
    .next_class_o(),
    .next_key_o  (),
    /* verilator lint_on PINCONNECTEMPTY */
    .init_done_o (init_done_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_reg_timer_ready, timer_arm_q |-> timer_ready)
  `SPS_ASSERT(a_reg_timer_class, timer_min_valid |-> !timer_min_class)

endmodule
