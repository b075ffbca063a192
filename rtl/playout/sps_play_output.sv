// =============================================================================
// sps_play_output.sv : playout release, slot release and counters
// =============================================================================

module sps_play_output
  import sps_pkg::*;
  import sps_playout_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [TIME_W-1:0] now_i,

    // Operation committed in stage 7
    input logic              [   FLOW_W-1:0] flow_i,
    input logic              [    EXT_W-1:0] seq_i,
    input logic              [   SLOT_W-1:0] slot_i,
    input logic                              jump_i,
    input logic                              discard_i,
    input logic                              flush_i,
    input logic              [SLOT_WORD_BITS-1:0] flushed_i,
    input logic                              command_i,
    input logic                              enable_i,

    // Packet released by an evaluation, with the numbers skipped before it
    input logic                  released_i,
    input logic [   EXT_W-1:0] release_seq_i,
    input logic [  SLOT_W-1:0] release_slot_i,
    input logic [   LEN_W-1:0] release_length_i,
    input logic [  SLOT_W-1:0] release_offset_i,

    // Release to the shaper
    output logic     release_valid_o,
    output release_t release_o,

    // Slot release to the merge
    output logic                    free_valid_o,
    output free_t                   free_o,
    input  logic                    free_ready_i,
    output logic [FREE_COUNT_W-1:0] free_count_o,

    output logic           cnt_valid_o,
    output playout_count_t cnt_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Slot release
  // ===========================================================================

  logic  free_push;
  logic  free_push_ready;
  free_t free_data;

  always_comb begin
    free_push = 1'b0;
    free_data = '0;
    free_data.flow = flow_i;
    if (discard_i) begin
      free_push         = 1'b1;
      free_data.ext_seq = seq_i;
      free_data.slot    = slot_i;
      // Only the egress moves B. A number below P was passed by a skip for a
      // later released packet, whose egress FREE moves B past it.
      free_data.advance = 1'b0;
    end else if (flush_i && (flushed_i != '0)) begin
      free_push      = 1'b1;
      free_data.slot = slot_i;
      free_data.word = 1'b1;
      free_data.mask = flushed_i;
    end
  end

  sps_fifo #(
      .DEPTH(FREE_DEPTH),
      .WIDTH($bits(free_t))
  ) u_free_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(free_push),
      .push_data_i (free_data),
      .push_ready_o(free_push_ready),
      .pop_valid_o (free_valid_o),
      .pop_data_o  (free_o),
      .pop_ready_i (free_ready_i),
      .count_o     (free_count_o)
  );

  // ===========================================================================
  // Release and counters
  // ===========================================================================

  logic                      cnt8_valid_q;
  logic [        FLOW_W-1:0] cnt8_flow_q;
  logic                      cnt8_jump_q;
  logic [        LOST_W-1:0] cnt8_skipped_q;
  logic                      cnt8_discarded_q;
  logic [SLOT_WORD_BITS-1:0] cnt8_flushed_q;
  logic [        LOST_W-1:0] count_skipped;
  logic [SLOT_WORD_BITS-1:0] count_flushed;

  assign count_skipped = released_i ? LOST_W'(release_offset_i) : '0;
  assign count_flushed = flush_i ? flushed_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_o       <= '0;
    end else begin
      release_valid_o        <= released_i || command_i;
      release_o              <= '0;
      release_o.flow         <= flow_i;
      release_o.release_time <= now_i;
      if (released_i) begin
        release_o.ext_seq <= release_seq_i;
        release_o.slot    <= release_slot_i;
        release_o.length  <= release_length_i;
      end else begin
        release_o.is_cmd <= 1'b1;
        release_o.cmd    <= enable_i ? FLOW_CMD_ENABLE : FLOW_CMD_DISABLE;
      end
    end
  end

  // The flushed count takes a cycle of its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt8_valid_q     <= 1'b0;
      cnt8_flow_q      <= '0;
      cnt8_jump_q      <= 1'b0;
      cnt8_skipped_q   <= '0;
      cnt8_discarded_q <= 1'b0;
      cnt8_flushed_q   <= '0;
      cnt_valid_o      <= 1'b0;
      cnt_o            <= '0;
    end else begin
      cnt8_valid_q     <= jump_i || (count_skipped != '0) || discard_i || (count_flushed != '0);
      cnt8_flow_q      <= flow_i;
      cnt8_jump_q      <= jump_i;
      cnt8_skipped_q   <= count_skipped;
      cnt8_discarded_q <= discard_i;
      cnt8_flushed_q   <= count_flushed;
      cnt_valid_o      <= cnt8_valid_q;
      cnt_o.flow       <= cnt8_flow_q;
      cnt_o.ts_jump    <= cnt8_jump_q;
      cnt_o.skipped    <= cnt8_skipped_q;
      cnt_o.discarded  <= cnt8_discarded_q;
      cnt_o.flushed    <= count_bits64(cnt8_flushed_q);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_play_free_room, free_push |-> free_push_ready)
  `SPS_ASSERT(a_play_one_output, !(released_i && (command_i || discard_i || flush_i)))

  `SPS_COVER(c_play_flush, free_push && free_data.word)

endmodule
