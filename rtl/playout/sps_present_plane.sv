// =============================================================================
// sps_present_plane.sv : present bits, summary and first-present search
// =============================================================================

module sps_present_plane
  import sps_pkg::*;
  import sps_playout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Search from the slot of P, stage 1
    input logic               search_valid_i,
    input ring_t              search_ring_i,
    input logic  [SLOT_W-1:0] search_slot_i,

    // First present slot in ring order, stage 4
    output logic              found_o,
    output logic [SLOT_W-1:0] found_slot_o,

    // Word read for an update, stage 6
    input logic                   fetch_valid_i,
    input logic [SLOT_WORD_W-1:0] fetch_word_i,

    // Word update, stage 7
    input  logic [   SLOT_WORD_W-1:0] base_word_i,
    output logic [SLOT_WORD_BITS-1:0] base_o,
    input  logic                      wr_valid_i,
    input  logic [   SLOT_WORD_W-1:0] wr_word_i,
    input  logic [SLOT_WORD_BITS-1:0] wr_bits_i,

    output logic [SLOT_WORDS-1:0] summary_o,
    output logic                  init_done_o
);

  `include "sps_assert.svh"

  localparam int unsigned LANE_IW = $clog2(GROUPS);

  function automatic logic [LANE_IW-1:0] first_group(input logic [GROUPS-1:0] bits);
    logic [LANE_IW-1:0] index;
    index = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = LANE_IW'(i);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic                   init_done_q;
  logic [SLOT_WORD_W-1:0] init_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_word_q <= '0;
    end else if (!init_done_q) begin
      init_word_q <= init_word_q + 1'b1;
      if (init_word_q == SLOT_WORD_W'(SLOT_WORDS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Memories
  // ===========================================================================

  // Three copies take the same writes: one for the word of P, one for the
  // next word the summary points to, and one for read-modify-write.
  logic                      write;
  logic [   SLOT_WORD_W-1:0] write_word;
  logic [SLOT_WORD_BITS-1:0] write_bits;
  logic [SLOT_WORD_BITS-1:0] word_p_rd;
  logic [SLOT_WORD_BITS-1:0] word_next_rd;
  logic [SLOT_WORD_BITS-1:0] fetch_rd;
  logic                      next_read;
  logic [   SLOT_WORD_W-1:0] next_word;

  assign write      = !init_done_q || wr_valid_i;
  assign write_word = init_done_q ? wr_word_i : init_word_q;
  assign write_bits = init_done_q ? wr_bits_i : '0;

  sps_ram_1r1w #(
      .DEPTH(SLOT_WORDS),
      .WIDTH(SLOT_WORD_BITS)
  ) u_word_p_ram (
      .clk_i    (clk_i),
      .rd_en_i  (search_valid_i),
      .rd_addr_i(search_slot_i[SLOT_W-1:BIT_W]),
      .rd_data_o(word_p_rd),
      .wr_en_i  (write),
      .wr_addr_i(write_word),
      .wr_data_i(write_bits)
  );

  sps_ram_1r1w #(
      .DEPTH(SLOT_WORDS),
      .WIDTH(SLOT_WORD_BITS)
  ) u_word_next_ram (
      .clk_i    (clk_i),
      .rd_en_i  (next_read),
      .rd_addr_i(next_word),
      .rd_data_o(word_next_rd),
      .wr_en_i  (write),
      .wr_addr_i(write_word),
      .wr_data_i(write_bits)
  );

  sps_ram_1r1w #(
      .DEPTH(SLOT_WORDS),
      .WIDTH(SLOT_WORD_BITS)
  ) u_fetch_ram (
      .clk_i    (clk_i),
      .rd_en_i  (fetch_valid_i),
      .rd_addr_i(fetch_word_i),
      .rd_data_o(fetch_rd),
      .wr_en_i  (write),
      .wr_addr_i(write_word),
      .wr_data_i(write_bits)
  );

  // ===========================================================================
  // Summary and update
  // ===========================================================================

  logic [    SLOT_WORDS-1:0] summary_q;
  logic                      last_valid_q;
  logic [   SLOT_WORD_W-1:0] last_word_q;
  logic [SLOT_WORD_BITS-1:0] last_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q    <= '0;
      last_valid_q <= 1'b0;
      last_word_q  <= '0;
      last_bits_q  <= '0;
    end else begin
      if (wr_valid_i && init_done_q) begin
        summary_q[wr_word_i] <= wr_bits_i != '0;
      end
      last_valid_q <= wr_valid_i && init_done_q;
      last_word_q  <= wr_word_i;
      last_bits_q  <= wr_bits_i;
    end
  end

  // The read one cycle earlier missed the write of that cycle
  assign base_o    = (last_valid_q && (last_word_q == base_word_i)) ? last_bits_q : fetch_rd;
  assign summary_o = summary_q;

  // ===========================================================================
  // Search stage 2: word of P, summary by group
  // ===========================================================================

  // Only rings of more than one word use the summary. Their words hold no
  // other flow's slots, and the words below_p and after the word of P are
  // searched apart so that the order wraps around the ring.
  logic                       s2_valid_q;
  ring_t                      s2_ring_q;
  logic  [        SLOT_W-1:0] s2_slot_q;
  logic  [SLOT_WORD_BITS-1:0] in_ring;
  logic  [SLOT_WORD_BITS-1:0] from_p;
  logic  [SLOT_WORD_BITS-1:0] above_p;
  logic  [SLOT_WORD_BITS-1:0] below_p;
  logic  [    SLOT_WORDS-1:0] words;
  logic  [    SLOT_WORDS-1:0] later;
  logic  [    SLOT_WORDS-1:0] earlier;
  logic  [   SLOT_WORD_W-1:0] word_p;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_ring_q  <= '0;
      s2_slot_q  <= '0;
    end else begin
      s2_valid_q <= search_valid_i;
      s2_ring_q  <= search_ring_i;
      s2_slot_q  <= search_slot_i;
    end
  end

  assign word_p  = s2_slot_q[SLOT_W-1:BIT_W];
  assign in_ring = ring_bits(s2_ring_q);
  assign from_p  = '1 << s2_slot_q[BIT_W-1:0];
  assign above_p = word_p_rd & in_ring & from_p;
  assign below_p = word_p_rd & in_ring & ~from_p;

  always_comb begin
    words = (s2_ring_q.ring_log > RING_LOG_W'(BIT_W)) ? ring_words(s2_ring_q) : '0;
    for (int unsigned i = 0; i < SLOT_WORDS; i++) begin
      later[i]   = words[i] && summary_q[i] && (SLOT_WORD_W'(i) > word_p);
      earlier[i] = words[i] && summary_q[i] && (SLOT_WORD_W'(i) < word_p);
    end
  end

  logic                   s3_valid_q;
  logic [SLOT_WORD_W-1:0] s3_word_p_q;
  logic                   s3_here_q;
  logic [      BIT_W-1:0] s3_here_bit_q;
  logic                   s3_wrap_q;
  logic [      BIT_W-1:0] s3_wrap_bit_q;
  logic [     GROUPS-1:0] s3_later_any_q;
  logic [     GROUPS-1:0] s3_earlier_any_q;
  logic [            3:0] s3_later_index_q  [GROUPS];
  logic [            3:0] s3_earlier_index_q[GROUPS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q       <= 1'b0;
      s3_word_p_q      <= '0;
      s3_here_q        <= 1'b0;
      s3_here_bit_q    <= '0;
      s3_wrap_q        <= 1'b0;
      s3_wrap_bit_q    <= '0;
      s3_later_any_q   <= '0;
      s3_earlier_any_q <= '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        s3_later_index_q[g]   <= '0;
        s3_earlier_index_q[g] <= '0;
      end
    end else begin
      s3_valid_q    <= s2_valid_q;
      s3_word_p_q   <= word_p;
      s3_here_q     <= above_p != '0;
      s3_here_bit_q <= first_bit64(above_p);
      s3_wrap_q     <= below_p != '0;
      s3_wrap_bit_q <= first_bit64(below_p);
      for (int unsigned g = 0; g < GROUPS; g++) begin
        s3_later_any_q[g]     <= later[g*GROUP_BITS+:GROUP_BITS] != '0;
        s3_earlier_any_q[g]   <= earlier[g*GROUP_BITS+:GROUP_BITS] != '0;
        s3_later_index_q[g]   <= first_bit16(later[g*GROUP_BITS+:GROUP_BITS]);
        s3_earlier_index_q[g] <= first_bit16(earlier[g*GROUP_BITS+:GROUP_BITS]);
      end
    end
  end

  // ===========================================================================
  // Search stage 3: next present word after P, read it
  // ===========================================================================

  logic [LANE_IW-1:0] later_group;
  logic [LANE_IW-1:0] earlier_group;
  logic               next_found;

  assign later_group = first_group(s3_later_any_q);
  assign earlier_group = first_group(s3_earlier_any_q);
  assign next_found = (s3_later_any_q != '0) || (s3_earlier_any_q != '0);
  assign next_word     = (s3_later_any_q != '0) ? {later_group, s3_later_index_q[later_group]}
                                                : {earlier_group, s3_earlier_index_q[earlier_group]};
  assign next_read = s3_valid_q && next_found && !s3_here_q;

  logic                   s4_valid_q;
  logic [SLOT_WORD_W-1:0] s4_word_p_q;
  logic                   s4_here_q;
  logic [      BIT_W-1:0] s4_here_bit_q;
  logic                   s4_wrap_q;
  logic [      BIT_W-1:0] s4_wrap_bit_q;
  logic                   s4_next_q;
  logic [SLOT_WORD_W-1:0] s4_next_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q     <= 1'b0;
      s4_word_p_q    <= '0;
      s4_here_q      <= 1'b0;
      s4_here_bit_q  <= '0;
      s4_wrap_q      <= 1'b0;
      s4_wrap_bit_q  <= '0;
      s4_next_q      <= 1'b0;
      s4_next_word_q <= '0;
    end else begin
      s4_valid_q     <= s3_valid_q;
      s4_word_p_q    <= s3_word_p_q;
      s4_here_q      <= s3_here_q;
      s4_here_bit_q  <= s3_here_bit_q;
      s4_wrap_q      <= s3_wrap_q;
      s4_wrap_bit_q  <= s3_wrap_bit_q;
      s4_next_q      <= next_found;
      s4_next_word_q <= next_word;
    end
  end

  // ===========================================================================
  // Search stage 4: result
  // ===========================================================================

  // Ring order from P: the rest of the word of P, the following words with
  // wrap, then the start of the word of P.
  assign found_o = s4_valid_q && (s4_here_q || s4_next_q || s4_wrap_q);

  always_comb begin
    if (s4_here_q) begin
      found_slot_o = {s4_word_p_q, s4_here_bit_q};
    end else if (s4_next_q) begin
      found_slot_o = {s4_next_word_q, first_bit64(word_next_rd)};
    end else begin
      found_slot_o = {s4_word_p_q, s4_wrap_bit_q};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_plane_next_present, s4_valid_q && !s4_here_q && s4_next_q |-> word_next_rd != '0)
  `SPS_ASSERT(a_plane_no_write_in_init, !(wr_valid_i && !init_done_q))
  `SPS_ASSERT_KNOWN(a_plane_found_known, found_o)

endmodule
