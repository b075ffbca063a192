// =============================================================================
// sps_regulator_issue.sv : regulator event queue and event issue
// =============================================================================

module sps_regulator_issue
  import sps_pkg::*;
  import sps_shaper_pkg::*;
#(
  parameter  int unsigned FLOWS = NUM_FLOWS,
  localparam int unsigned ID_W  = $clog2(FLOWS)
) (
  input logic clk_i,
  input logic rst_ni,

  // RELEASEs and flow commands in the order of acceptance
  input logic            event_valid_i,
  input event_e          event_kind_i,
  input logic [ID_W-1:0] event_flow_i,

  // Claimants ahead of the queue: the departure test, the near register and
  // the regulator timer
  input logic            depart_issue_i,
  input logic [ID_W-1:0] depart_flow_i,
  input logic            near_issue_i,
  input logic [ID_W-1:0] near_flow_i,
  input logic            timer_pop_i,
  input logic [ID_W-1:0] timer_flow_i,

  // Event entering the flow pipeline
  output logic            issue_valid_o,
  output event_e          issue_kind_o,
  output logic [ID_W-1:0] issue_flow_o
);

  `include "sps_assert.svh"

  // The event queue holds the releases, an enable and a disable of every flow
  localparam int unsigned EVENT_DEPTH = (REG_PLACES + 2) * FLOWS;

  typedef struct packed {
    event_e          kind;
    logic [ID_W-1:0] flow;
  } queued_t;

  // ===========================================================================
  // Event queue
  // ===========================================================================

  // One event enters the flow pipeline per cycle: a departure first, then the
  // near timer, then the regulator timer, then the release and command queue.
  // An event may follow a departure of its flow closely. The departure's TDT
  // and G are forwarded to it in M1 to M4, and a GCRA write in the cycle of
  // its read is bypassed in M1.
  logic                                    queue_valid;
  queued_t                                 queue_head;
  logic                                    queue_push_ready;
  logic        [$clog2(EVENT_DEPTH+1)-1:0] queue_count;
  logic                                    queue_pop;

  sps_ram_fifo #(
    .DEPTH(EVENT_DEPTH),
    .WIDTH($bits(queued_t))
  ) u_event_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(event_valid_i),
    .push_data_i (queued_t'{kind: event_kind_i, flow: event_flow_i}),
    .push_ready_o(queue_push_ready),
    .pop_valid_o (queue_valid),
    .pop_data_o  (queue_head),
    .pop_ready_i (queue_pop),
    .count_o     (queue_count)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================

  assign queue_pop = queue_valid && !depart_issue_i && !near_issue_i && !timer_pop_i;

  always_comb begin
    issue_valid_o = 1'b1;
    issue_kind_o  = EV_DEPART;
    issue_flow_o  = depart_flow_i;
    if (depart_issue_i) begin
      issue_kind_o = EV_DEPART;
      issue_flow_o = depart_flow_i;
    end else if (near_issue_i) begin
      issue_kind_o = EV_TIMER;
      issue_flow_o = near_flow_i;
    end else if (timer_pop_i) begin
      issue_kind_o = EV_TIMER;
      issue_flow_o = timer_flow_i;
    end else if (queue_pop) begin
      issue_kind_o = queue_head.kind;
      issue_flow_o = queue_head.flow;
    end else begin
      issue_valid_o = 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Each flow has at most its releases, an enable and a disable queued
  `SPS_ASSERT(a_reg_queue_room, event_valid_i |-> queue_push_ready)
  `SPS_ASSERT(a_reg_queue_bound, 32'(queue_count) <= EVENT_DEPTH)
  `SPS_ASSERT(a_reg_one_claim, 32'(depart_issue_i) + 32'(near_issue_i) + 32'(timer_pop_i) <= 1)

endmodule
