// =============================================================================
// sps_play_flush.sv : walk of a disabled flow's present words
// =============================================================================

module sps_play_flush
  import sps_pkg::*;
  import sps_playout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Disable committed
    input logic                   start_valid_i,
    input logic  [    FLOW_W-1:0] start_flow_i,
    input ring_t                  start_ring_i,
    input logic  [SLOT_WORDS-1:0] summary_i,

    // One word to flush, or the end of the walk
    output logic                   op_valid_o,
    output logic                   op_end_o,
    output logic [     FLOW_W-1:0] op_flow_o,
    output logic [SLOT_WORD_W-1:0] op_word_o,
    input  logic                   op_take_i
);

  `include "sps_assert.svh"

  typedef enum logic [1:0] {
    FLUSH_IDLE = 2'd0,
    FLUSH_LOAD = 2'd1,
    FLUSH_WALK = 2'd2
  } flush_state_e;

  flush_state_e                   state_q;
  logic         [     FLOW_W-1:0] flow_q;
  ring_t                          ring_q;
  logic         [ SLOT_WORDS-1:0] todo_q;
  logic                           next_valid_q;
  logic         [SLOT_WORD_W-1:0] next_word_q;
  logic         [ SLOT_WORDS-1:0] load;

  // A ring of one word shares it with other flows, so the word is flushed
  // whether or not the summary marks it. A larger ring owns its words, and
  // only those marked hold present slots.
  always_comb begin
    if (ring_q.ring_log > RING_LOG_W'(BIT_W)) begin
      load = summary_i & ring_words(ring_q);
    end else begin
      load = '0;
      load[ring_q.ring_base[SLOT_W-1:BIT_W]] = 1'b1;
    end
  end

  // The next word is found one cycle after the previous one was taken, so
  // the walk issues at most every second cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= FLUSH_IDLE;
      flow_q       <= '0;
      ring_q       <= '0;
      todo_q       <= '0;
      next_valid_q <= 1'b0;
      next_word_q  <= '0;
    end else begin
      case (state_q)
        FLUSH_IDLE: begin
          if (start_valid_i) begin
            state_q <= FLUSH_LOAD;
            flow_q  <= start_flow_i;
            ring_q  <= start_ring_i;
          end
        end
        FLUSH_LOAD: begin
          state_q      <= FLUSH_WALK;
          todo_q       <= load;
          next_valid_q <= 1'b0;
        end
        FLUSH_WALK: begin
          if (next_valid_q) begin
            if (op_take_i) begin
              todo_q[next_word_q] <= 1'b0;
              next_valid_q        <= 1'b0;
            end
          end else if (todo_q != '0) begin
            next_valid_q <= 1'b1;
            next_word_q  <= first_bit256(todo_q);
          end else if (op_take_i) begin
            state_q <= FLUSH_IDLE;
          end
        end
        default: begin
          state_q <= FLUSH_IDLE;
        end
      endcase
    end
  end

  assign op_valid_o = (state_q == FLUSH_WALK) && (next_valid_q || (todo_q == '0));
  assign op_end_o   = !next_valid_q;
  assign op_flow_o  = flow_q;
  assign op_word_o  = next_word_q;

  `SPS_ASSERT(a_flush_take_valid, op_take_i |-> op_valid_o)
  `SPS_ASSERT(a_flush_one_walk, start_valid_i |-> state_q == FLUSH_IDLE)
  `SPS_COVER(c_flush_word, op_take_i && !op_end_o)

endmodule
