// =============================================================================
// sps_play_arbiter.sv : pending evaluations, credits and flow interlock
// =============================================================================

module sps_play_arbiter
  import sps_pkg::*;
  import sps_playout_pkg::*;
#(
    parameter int unsigned CREDITS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Evaluation requests
    input logic              credit_valid_i,
    input logic [FLOW_W-1:0] credit_flow_i,
    input logic              fire_valid_i,
    input logic [FLOW_W-1:0] fire_flow_i,
    input logic              wake_valid_i,
    input logic [FLOW_W-1:0] wake_flow_i,
    input logic              drop_valid_i,
    input logic [FLOW_W-1:0] drop_flow_i,

    // Interlock of operations that read and write the play state
    input  logic              lock_valid_i,
    input  logic [FLOW_W-1:0] lock_flow_i,
    input  logic              unlock_valid_i,
    input  logic [FLOW_W-1:0] unlock_flow_i,
    input  logic [FLOW_W-1:0] query_flow_i,
    output logic              query_busy_o,

    // Next evaluation
    output logic                pick_valid_o,
    output logic [  FLOW_W-1:0] pick_flow_o,
    output logic [CREDIT_W-1:0] pick_credits_o,
    input  logic                pick_take_i
);

  `include "sps_assert.svh"

  logic [NUM_FLOWS-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_FLOWS-1:0] wake_q;
  logic [NUM_FLOWS-1:0] busy_q;
  logic [NUM_FLOWS-1:0] request;

  // ===========================================================================
  // Pending bits
  // ===========================================================================

  // A request that arrives in the cycle its flow is taken stays pending, so
  // the evaluation that follows sees it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      wake_q   <= '0;
      busy_q   <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
        logic take;
        logic drop;
        take = pick_take_i && (pick_flow_o == FLOW_W'(f));
        drop = drop_valid_i && (drop_flow_i == FLOW_W'(f));
        credit_q[f] <= ((take || drop) ? '0 : credit_q[f])
                    + CREDIT_W'(credit_valid_i && (credit_flow_i == FLOW_W'(f)));
        wake_q[f]   <= (wake_q[f] && !take && !drop)
                    || (fire_valid_i && (fire_flow_i == FLOW_W'(f)))
                    || (wake_valid_i && (wake_flow_i == FLOW_W'(f)));
        busy_q[f]   <= (busy_q[f] && !(unlock_valid_i && (unlock_flow_i == FLOW_W'(f))))
                    || take || (lock_valid_i && (lock_flow_i == FLOW_W'(f)));
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
      request[f] = ((credit_q[f] != '0) || wake_q[f]) && !busy_q[f];
    end
  end

  assign query_busy_o = busy_q[query_flow_i];

  // ===========================================================================
  // Pick
  // ===========================================================================

  sps_play_pick u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (request),
      .pick_valid_o(pick_valid_o),
      .pick_flow_o (pick_flow_o),
      .pick_take_i (pick_take_i)
  );

  assign pick_credits_o = credit_q[pick_flow_o];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The shaper returns no more credits than the flow has
  `SPS_ASSERT(a_arb_credit_bound, credit_valid_i |-> 32'(credit_q[credit_flow_i]) < CREDITS)
  `SPS_ASSERT(a_arb_lock_free, lock_valid_i |-> !busy_q[lock_flow_i])
  `SPS_ASSERT(a_arb_unlock_held, unlock_valid_i |-> busy_q[unlock_flow_i])
  `SPS_ASSERT(a_arb_one_issue, !(lock_valid_i && pick_take_i))

endmodule
