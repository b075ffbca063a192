// =============================================================================
// sps_play_search.sv : playout stages 4 to 6, candidate, deadline and fetch
// =============================================================================

module sps_play_search
  import sps_pkg::*;
  import sps_playout_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [DEADLINE_W-1:0] now_i,

    // Search of stage 4, operation and start of the search in stage 5
    input logic                  searched4_i,
    input op_e                   kind5_i,
    input logic [DEADLINE_W-1:0] deadline5_i,
    input logic [     EXT_W-1:0] pointer5_i,
    input logic [    SLOT_W-1:0] slot_p5_i,
    input logic [RING_LOG_W-1:0] ring_log5_i,

    // Operation of stage 6, and the packet stored by the commits ahead of it
    input logic                   valid6_i,
    input op_e                    kind6_i,
    input logic [SLOT_WORD_W-1:0] word6_i,
    input logic                   searched6_i,
    input logic                   other6_valid_i,
    input logic [     SLOT_W-1:0] other6_offset_i,
    input logic [SLOT_WORD_W-1:0] other6_word_i,

    // First present slot from the present plane, in stage 4
    input logic              found_i,
    input logic [SLOT_W-1:0] found_slot_i,

    // Metadata of the first present slot, read in stage 4
    input slot_meta_t meta_rd_i,

    // Due stored packet in stage 6, word fetch for the update
    output logic                   stage_due_o,
    output logic                   fetch_o,
    output logic [SLOT_WORD_W-1:0] fetch_word_o,

    // Candidate of the search and fetched word in stage 7
    output candidate_t                   search_o,
    output logic       [SLOT_WORD_W-1:0] fetch_word_q_o
);

  `include "sps_assert.svh"

  localparam int unsigned HALF_DL_W = DEADLINE_W / 2;

  // ===========================================================================
  // Stage 4: first present slot
  // ===========================================================================

  logic              s5_found_q;
  logic [SLOT_W-1:0] s5_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_found_q <= 1'b0;
      s5_slot_q  <= '0;
    end else begin
      s5_found_q <= found_i && searched4_i;
      s5_slot_q  <= found_slot_i;
    end
  end

  // ===========================================================================
  // Stage 5: candidate from the search, deadline compare low half
  // ===========================================================================

  candidate_t                  search;
  logic       [    SLOT_W-1:0] search_offset;
  logic       [DEADLINE_W-1:0] deadline5;
  logic       [   HALF_DL_W:0] due_lo;
  logic       [ HALF_DL_W-1:0] due_hi0;
  logic       [ HALF_DL_W-1:0] due_hi1;
  candidate_t                  s6_search_q;
  logic                        s6_borrow_q;
  logic       [           1:0] s6_sign_q;

  assign search_offset = (s5_slot_q - slot_p5_i) & ring_mask(ring_log5_i);

  always_comb begin
    search          = '0;
    search.valid    = s5_found_q;
    search.offset   = search_offset;
    search.seq      = pointer5_i + EXT_W'(search_offset);
    search.seq_next = pointer5_i + EXT_W'(search_offset) + 1'b1;
    search.slot     = s5_slot_q;
    search.length   = meta_rd_i.length;
    search.deadline = meta_rd_i.deadline;
  end

  // now >= deadline, serially in DEADLINE_W bits. The high half is formed
  // for both values of the low half's borrow.
  assign deadline5 = (kind5_i == OP_STORE) ? deadline5_i : meta_rd_i.deadline;
  assign due_lo    = {1'b0, now_i[HALF_DL_W-1:0]} - {1'b0, deadline5[HALF_DL_W-1:0]};
  assign due_hi0   = now_i[DEADLINE_W-1:HALF_DL_W] + ~deadline5[DEADLINE_W-1:HALF_DL_W] + 1'b1;
  assign due_hi1   = now_i[DEADLINE_W-1:HALF_DL_W] + ~deadline5[DEADLINE_W-1:HALF_DL_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_search_q <= '0;
      s6_borrow_q <= 1'b0;
      s6_sign_q   <= '0;
    end else begin
      s6_search_q <= search;
      s6_borrow_q <= due_lo[HALF_DL_W];
      s6_sign_q   <= {due_hi1[HALF_DL_W-1], due_hi0[HALF_DL_W-1]};
    end
  end

  // ===========================================================================
  // Stage 6: due, word fetch for the update
  // ===========================================================================

  logic                         due6;
  candidate_t                   s7_search_q;
  logic                         other6;
  logic       [SLOT_WORD_W-1:0] s7_fetch_word_q;

  assign due6        = !s6_sign_q[s6_borrow_q];
  assign stage_due_o = valid6_i && (kind6_i == OP_STORE) && due6;
  assign other6      = other6_valid_i
                    && (!s6_search_q.valid || (other6_offset_i < s6_search_q.offset));

  always_comb begin
    fetch_o      = 1'b0;
    fetch_word_o = word6_i;
    if (valid6_i) begin
      case (kind6_i)
        OP_STORE, OP_FLUSH: begin
          fetch_o = 1'b1;
        end
        OP_EVAL: begin
          fetch_o = searched6_i && (s6_search_q.valid || other6);
          fetch_word_o = other6 ? other6_word_i : s6_search_q.slot[SLOT_W-1:BIT_W];
        end
        default: begin
          fetch_o = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_search_q     <= '0;
      s7_fetch_word_q <= '0;
    end else begin
      s7_search_q     <= s6_search_q;
      s7_search_q.due <= due6;
      s7_fetch_word_q <= fetch_word_o;
    end
  end

  assign search_o       = s7_search_q;
  assign fetch_word_q_o = s7_fetch_word_q;

endmodule
