// =============================================================================
// sps_play_issue.sv : one play operation per cycle from three sources
// =============================================================================

module sps_play_issue
  import sps_pkg::*;
  import sps_playout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Time map output, in WRITTEN order
    input  logic                             head_valid_i,
    input  stream_payload_t                  head_i,
    input  logic            [    FLOW_W-1:0] head_flow_i,
    input  logic            [DEADLINE_W-1:0] head_deadline_i,
    input  logic                             head_jump_i,
    input  logic                             head_busy_i,
    output logic                             head_take_o,

    // Evaluation
    input  logic                pick_valid_i,
    input  logic [  FLOW_W-1:0] pick_flow_i,
    input  logic [CREDIT_W-1:0] pick_credits_i,
    output logic                pick_take_o,

    // Flush walk
    input  logic                   flush_valid_i,
    input  logic                   flush_end_i,
    input  logic [     FLOW_W-1:0] flush_flow_i,
    input  logic [SLOT_WORD_W-1:0] flush_word_i,
    output logic                   flush_take_o,

    // Room in the slot release queue
    input logic [FREE_COUNT_W-1:0] free_count_i,
    input logic                    free_done_i,

    output logic issue_o,
    output op_t  issue_op_o,
    output logic lock_o,
    output logic drop_o
);

  `include "sps_assert.svh"

  // A flush word goes first, then evaluations and the time map's output
  // take turns. A command waits until no evaluation of its flow is in
  // flight, and a disable also waits for the previous flush walk to end.
  // Every store and flush word reserves a place in the slot release queue
  // when it issues, because it may release a slot when it commits.
  localparam int unsigned FLIGHT_W = 4;

  logic [FLIGHT_W-1:0] free_flight_q;
  logic                free_room;
  logic                flush_busy_q;
  logic                prefer_eval_q;
  logic                head_ok;
  logic                flush_ok;
  logic                eval_ok;
  logic                frees_issued;
  logic                head_enable;
  logic                head_disable;

  assign free_room    = (32'(free_count_i) + 32'(free_flight_q)) < FREE_DEPTH;
  assign head_enable  = head_i.is_cmd && (head_i.cmd == FLOW_CMD_ENABLE);
  assign head_disable = head_i.is_cmd && (head_i.cmd == FLOW_CMD_DISABLE);

  always_comb begin
    head_ok = 1'b0;
    if (head_valid_i && init_done_i) begin
      if (!head_i.is_cmd) begin
        head_ok = free_room;
      end else if (head_enable) begin
        head_ok = !head_busy_i;
      end else if (head_disable) begin
        head_ok = !head_busy_i && !flush_busy_q;
      end else begin
        head_ok = 1'b1;
      end
    end
  end

  assign flush_ok = flush_valid_i && (flush_end_i || free_room);
  assign eval_ok  = pick_valid_i && init_done_i;

  // ===========================================================================
  // Choice
  // ===========================================================================

  always_comb begin
    flush_take_o = 1'b0;
    pick_take_o  = 1'b0;
    head_take_o  = 1'b0;
    if (flush_ok) begin
      flush_take_o = 1'b1;
    end else if (eval_ok && (!head_ok || prefer_eval_q)) begin
      pick_take_o = 1'b1;
    end else if (head_ok) begin
      head_take_o = 1'b1;
    end
  end

  always_comb begin
    issue_op_o          = '0;
    issue_op_o.flow     = head_flow_i;
    issue_op_o.seq      = head_i.ext_seq;
    issue_op_o.slot     = head_i.slot;
    issue_op_o.length   = head_i.length;
    issue_op_o.start    = head_i.start;
    issue_op_o.error    = head_i.error;
    issue_op_o.jump     = head_jump_i;
    issue_op_o.deadline = head_deadline_i;
    if (flush_take_o) begin
      issue_op_o      = '0;
      issue_op_o.kind = flush_end_i ? OP_FLUSH_END : OP_FLUSH;
      issue_op_o.flow = flush_flow_i;
      issue_op_o.slot = {flush_word_i, BIT_W'(0)};
    end else if (pick_take_o) begin
      issue_op_o         = '0;
      issue_op_o.kind    = OP_EVAL;
      issue_op_o.flow    = pick_flow_i;
      issue_op_o.credits = pick_credits_i;
    end else if (!head_i.is_cmd) begin
      issue_op_o.kind = OP_STORE;
    end else if (head_enable) begin
      issue_op_o.kind = OP_ENABLE;
    end else if (head_disable) begin
      issue_op_o.kind = OP_DISABLE;
    end else begin
      issue_op_o.kind = OP_NONE;
    end
  end

  assign issue_o = (flush_take_o || pick_take_o || head_take_o) && (issue_op_o.kind != OP_NONE);
  assign lock_o = head_take_o && (head_enable || head_disable);
  assign drop_o = head_take_o && head_enable;
  assign frees_issued = issue_o && ((issue_op_o.kind == OP_STORE) || (issue_op_o.kind == OP_FLUSH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_flight_q <= '0;
      flush_busy_q  <= 1'b0;
      prefer_eval_q <= 1'b0;
    end else begin
      free_flight_q <= free_flight_q + FLIGHT_W'(frees_issued) - FLIGHT_W'(free_done_i);
      if (head_take_o && head_disable) begin
        flush_busy_q <= 1'b1;
      end else if (flush_take_o && flush_end_i) begin
        flush_busy_q <= 1'b0;
      end
      if (eval_ok && head_ok && !flush_ok) begin
        prefer_eval_q <= !prefer_eval_q;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_issue_flight, 32'(free_flight_q) <= 8)
  `SPS_ASSERT(a_issue_one, $onehot0({flush_take_o, pick_take_o, head_take_o}))
  `SPS_ASSERT(a_issue_command_known,
              !(head_take_o && head_i.is_cmd && !head_enable && !head_disable))
  `SPS_ASSERT(a_issue_enable_after_flush,
              head_take_o && head_enable |-> !(flush_busy_q && (flush_flow_i == head_flow_i)))

endmodule
