// =============================================================================
// sps_slot_manager.sv : claimed slot plane and claimed counts
// =============================================================================

module sps_slot_manager
  import sps_pkg::*;
  import sps_merge_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Initialization
    input logic              init_i,
    input logic [FLOW_W-1:0] init_addr_i,

    // Claim or release
    input slot_op_e                      op_i,
    input logic     [        FLOW_W-1:0] flow_i,
    input logic     [         EXT_W-1:0] ext_i,
    input ring_t                         ring_i,
    input logic     [        SLOT_W-1:0] free_slot_i,
    input logic     [SLOT_WORD_BITS-1:0] free_mask_i,

    // Claim result, four cycles later
    output slot_result_t result_o,

    // Slots of one flow claimed or in flight
    input  logic [FLOW_W-1:0] probe_flow_i,
    output logic              probe_held_o,

    output logic [NUM_FLOWS-1:0] claimed_o
);

  `include "sps_assert.svh"

  localparam int unsigned BIT_W = SLOT_W - SLOT_WORD_W;

  typedef struct packed {
    logic [SLOT_WORD_BITS-1:0] lap;
    logic [SLOT_WORD_BITS-1:0] claimed;
  } slot_word_t;

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  slot_op_e                          m7_op_q;
  logic         [        FLOW_W-1:0] m7_flow_q;
  logic         [        SLOT_W-1:0] m7_slot_q;
  logic                              m7_lap_q;
  logic         [SLOT_WORD_BITS-1:0] m7_mask_q;

  slot_op_e                          m8_op_q;
  logic         [        FLOW_W-1:0] m8_flow_q;
  logic         [        SLOT_W-1:0] m8_slot_q;
  logic                              m8_lap_q;
  logic         [SLOT_WORD_BITS-1:0] m8_mask_q;
  logic                              m8_hit10_q;
  logic                              m8_hit11_q;

  slot_op_e                          m9_op_q;
  logic         [        FLOW_W-1:0] m9_flow_q;
  logic         [        SLOT_W-1:0] m9_slot_q;
  logic                              m9_lap_q;
  logic         [SLOT_WORD_BITS-1:0] m9_mask_q;
  slot_word_t                        m9_word_q;
  logic                              m9_near_q;

  slot_op_e                          m10_op_q;
  logic         [        FLOW_W-1:0] m10_flow_q;
  logic         [   SLOT_WORD_W-1:0] m10_index_q;
  slot_word_t                        m10_word_q;
  logic                              m10_claims_q;
  logic                              m10_freed_one_q;
  logic         [SLOT_WORD_BITS-1:0] m10_freed_mask_q;
  slot_result_t                      m10_result_q;

  slot_word_t                        m11_word_q;
  logic                              m11_count_q;
  logic         [        FLOW_W-1:0] m11_flow_q;
  logic                              m11_inc_q;
  logic         [           BIT_W:0] m11_dec_q;
  logic                              m11_near1_q;
  logic                              m11_near2_q;

  logic                              m12_write_q;
  logic         [        FLOW_W-1:0] m12_flow_q;
  logic         [       CLAIM_W-1:0] m12_count_q;

  logic         [       CLAIM_W-1:0] m13_count_q;

  logic         [     NUM_FLOWS-1:0] claimed_q;

  // ===========================================================================
  // Memories
  // ===========================================================================

  slot_word_t                        plane_rd;
  logic                              plane_wr;
  logic         [   SLOT_WORD_W-1:0] plane_wr_addr;
  slot_word_t                        plane_wr_data;
  logic         [       CLAIM_W-1:0] count_rd;
  logic                              count_wr;
  logic         [        FLOW_W-1:0] count_wr_addr;
  logic         [       CLAIM_W-1:0] count_wr_data;

  assign plane_wr      = init_i || (m10_op_q != SLOT_NONE);
  assign plane_wr_addr = init_i ? init_addr_i[SLOT_WORD_W-1:0] : m10_index_q;
  assign plane_wr_data = init_i ? '0 : m10_word_q;
  assign count_wr      = init_i || m12_write_q;
  assign count_wr_addr = init_i ? init_addr_i : m12_flow_q;
  assign count_wr_data = init_i ? '0 : m12_count_q;

  sps_ram_1r1w #(
      .DEPTH(SLOT_WORDS),
      .WIDTH(LAP_WORD_W)
  ) u_plane_ram (
      .clk_i    (clk_i),
      .rd_en_i  (m7_op_q != SLOT_NONE),
      .rd_addr_i(m7_slot_q[SLOT_W-1:BIT_W]),
      .rd_data_o(plane_rd),
      .wr_en_i  (plane_wr),
      .wr_addr_i(plane_wr_addr),
      .wr_data_i(plane_wr_data)
  );

  sps_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(CLAIM_W)
  ) u_count_ram (
      .clk_i    (clk_i),
      .rd_en_i  (m10_op_q != SLOT_NONE),
      .rd_addr_i(m10_flow_q),
      .rd_data_o(count_rd),
      .wr_en_i  (count_wr),
      .wr_addr_i(count_wr_addr),
      .wr_data_i(count_wr_data)
  );

  // ===========================================================================
  // Stage 6: slot index and lap
  // ===========================================================================

  logic [SLOT_W-1:0] ring_mask;
  logic [SLOT_W-1:0] claim_slot;
  logic              claim_lap;

  assign ring_mask  = SLOT_W'(ring_size(ring_i.ring_log) - 1'b1);
  assign claim_slot = ring_i.ring_base + (ext_i[SLOT_W-1:0] & ring_mask);
  assign claim_lap  = ext_i[{1'b0, ring_i.ring_log}];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m7_op_q   <= SLOT_NONE;
      m7_flow_q <= '0;
      m7_slot_q <= '0;
      m7_lap_q  <= 1'b0;
      m7_mask_q <= '0;
    end else begin
      m7_op_q   <= op_i;
      m7_flow_q <= flow_i;
      m7_slot_q <= (op_i == SLOT_CLAIM) ? claim_slot : free_slot_i;
      m7_lap_q  <= claim_lap;
      m7_mask_q <= free_mask_i;
    end
  end

  // ===========================================================================
  // Stage 7: read the word
  // ===========================================================================

  logic [SLOT_WORD_W-1:0] m7_index;
  logic [SLOT_WORD_W-1:0] m8_index;

  assign m7_index = m7_slot_q[SLOT_W-1:BIT_W];
  assign m8_index = m8_slot_q[SLOT_W-1:BIT_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m8_op_q    <= SLOT_NONE;
      m8_flow_q  <= '0;
      m8_slot_q  <= '0;
      m8_lap_q   <= 1'b0;
      m8_mask_q  <= '0;
      m8_hit10_q <= 1'b0;
      m8_hit11_q <= 1'b0;
    end else begin
      m8_op_q    <= m7_op_q;
      m8_flow_q  <= m7_flow_q;
      m8_slot_q  <= m7_slot_q;
      m8_lap_q   <= m7_lap_q;
      m8_mask_q  <= m7_mask_q;
      m8_hit10_q <= (m9_op_q != SLOT_NONE) && (m9_slot_q[SLOT_W-1:BIT_W] == m7_index);
      m8_hit11_q <= (m10_op_q != SLOT_NONE) && (m10_index_q == m7_index);
    end
  end

  // ===========================================================================
  // Stage 8: merge the writes that the read missed
  // ===========================================================================

  slot_word_t m8_word;

  always_comb begin
    if (m8_hit10_q) begin
      m8_word = m10_word_q;
    end else if (m8_hit11_q) begin
      m8_word = m11_word_q;
    end else begin
      m8_word = plane_rd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m9_op_q   <= SLOT_NONE;
      m9_flow_q <= '0;
      m9_slot_q <= '0;
      m9_lap_q  <= 1'b0;
      m9_mask_q <= '0;
      m9_word_q <= '0;
      m9_near_q <= 1'b0;
    end else begin
      m9_op_q   <= m8_op_q;
      m9_flow_q <= m8_flow_q;
      m9_slot_q <= m8_slot_q;
      m9_lap_q  <= m8_lap_q;
      m9_mask_q <= m8_mask_q;
      m9_word_q <= m8_word;
      m9_near_q <= (m9_op_q != SLOT_NONE) && (m9_slot_q[SLOT_W-1:BIT_W] == m8_index);
    end
  end

  // ===========================================================================
  // Stage 9: claim or release, with the event just ahead forwarded
  // ===========================================================================

  slot_word_t                      word;
  slot_word_t                      word_new;
  logic       [         BIT_W-1:0] bit_index;
  logic                            was_claimed;
  logic                            same_lap;
  logic                            accept;
  logic                            duplicate;
  logic                            overrun;
  logic       [SLOT_WORD_BITS-1:0] freed_mask;

  assign word        = m9_near_q ? m10_word_q : m9_word_q;
  assign bit_index   = m9_slot_q[BIT_W-1:0];
  assign was_claimed = word.claimed[bit_index];
  assign same_lap    = (word.lap[bit_index] == m9_lap_q);

  always_comb begin
    word_new   = word;
    accept     = 1'b0;
    duplicate  = 1'b0;
    overrun    = 1'b0;
    freed_mask = '0;
    unique case (m9_op_q)
      SLOT_CLAIM: begin
        if (!was_claimed) begin
          accept                      = 1'b1;
          word_new.claimed[bit_index] = 1'b1;
          word_new.lap[bit_index]     = m9_lap_q;
        end else if (same_lap) begin
          duplicate = 1'b1;
        end else begin
          overrun = 1'b1;
        end
      end
      SLOT_FREE_ONE: begin
        word_new.claimed[bit_index] = 1'b0;
        freed_mask[bit_index]       = was_claimed;
      end
      SLOT_FREE_WORD: begin
        word_new.claimed = word.claimed & ~m9_mask_q;
        freed_mask       = word.claimed & m9_mask_q;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m10_op_q         <= SLOT_NONE;
      m10_flow_q       <= '0;
      m10_index_q      <= '0;
      m10_word_q       <= '0;
      m10_claims_q     <= 1'b0;
      m10_freed_one_q  <= 1'b0;
      m10_freed_mask_q <= '0;
      m10_result_q     <= '0;
    end else begin
      m10_op_q               <= m9_op_q;
      m10_flow_q             <= m9_flow_q;
      m10_index_q            <= m9_slot_q[SLOT_W-1:BIT_W];
      m10_word_q             <= word_new;
      m10_claims_q           <= accept;
      m10_freed_one_q        <= (m9_op_q == SLOT_FREE_ONE) && was_claimed;
      m10_freed_mask_q       <= (m9_op_q == SLOT_FREE_WORD) ? freed_mask : '0;
      m10_result_q.accepted  <= accept;
      m10_result_q.duplicate <= duplicate;
      m10_result_q.overrun   <= overrun;
      m10_result_q.slot      <= m9_slot_q;
    end
  end

  assign result_o = m10_result_q;

  // ===========================================================================
  // Stage 10: write the word, count the released slots
  // ===========================================================================

  logic [BIT_W:0] freed_count;

  always_comb begin
    freed_count = '0;
    for (int b = 0; b < SLOT_WORD_BITS; b++) begin
      freed_count = freed_count + (BIT_W + 1)'(m10_freed_mask_q[b]);
    end
    if (m10_freed_one_q) begin
      freed_count = (BIT_W + 1)'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m11_word_q  <= '0;
      m11_count_q <= 1'b0;
      m11_flow_q  <= '0;
      m11_inc_q   <= 1'b0;
      m11_dec_q   <= '0;
      m11_near1_q <= 1'b0;
      m11_near2_q <= 1'b0;
    end else begin
      m11_word_q  <= m10_word_q;
      m11_count_q <= (m10_op_q != SLOT_NONE);
      m11_flow_q  <= m10_flow_q;
      m11_inc_q   <= m10_claims_q;
      m11_dec_q   <= freed_count;
      m11_near1_q <= (m10_op_q != SLOT_NONE) && m11_count_q && (m11_flow_q == m10_flow_q);
      m11_near2_q <= (m10_op_q != SLOT_NONE) && m12_write_q && (m12_flow_q == m10_flow_q);
    end
  end

  // ===========================================================================
  // Stage 11: claimed count
  // ===========================================================================

  logic [CLAIM_W-1:0] count_old;
  logic [CLAIM_W-1:0] count_new;

  always_comb begin
    if (m11_near1_q) begin
      count_old = m12_count_q;
    end else if (m11_near2_q) begin
      count_old = m13_count_q;
    end else begin
      count_old = count_rd;
    end
  end

  assign count_new = count_old + CLAIM_W'(m11_inc_q) - CLAIM_W'(m11_dec_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m12_write_q <= 1'b0;
      m12_flow_q  <= '0;
      m12_count_q <= '0;
      m13_count_q <= '0;
      claimed_q   <= '0;
    end else begin
      m12_write_q <= m11_count_q;
      m12_flow_q  <= m11_flow_q;
      m12_count_q <= count_new;
      m13_count_q <= m12_count_q;
      if (m11_count_q) begin
        claimed_q[m11_flow_q] <= (count_new != '0);
      end
    end
  end

  assign claimed_o = claimed_q;

  // ===========================================================================
  // Probe of one flow
  // ===========================================================================

  // The probe sees the claimed flag as it will be in the next cycle, so an
  // op in stage 11 counts by its result and every earlier op as held.
  logic probe_counted;
  logic probe_in_flight;

  assign probe_counted = (m11_count_q && (m11_flow_q == probe_flow_i)) ? (count_new != '0)
                                                                       : claimed_q[probe_flow_i];

  assign probe_in_flight = ((op_i != SLOT_NONE) && (flow_i == probe_flow_i))
                         || ((m7_op_q != SLOT_NONE) && (m7_flow_q == probe_flow_i))
                         || ((m8_op_q != SLOT_NONE) && (m8_flow_q == probe_flow_i))
                         || ((m9_op_q != SLOT_NONE) && (m9_flow_q == probe_flow_i))
                         || ((m10_op_q != SLOT_NONE) && (m10_flow_q == probe_flow_i));

  assign probe_held_o = probe_counted || probe_in_flight;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_slot_no_op_in_init, init_i |-> (op_i == SLOT_NONE))
  `SPS_ASSERT(a_slot_one_result, $onehot0({accept, duplicate, overrun}))
  `SPS_ASSERT(a_slot_free_claimed, (m9_op_q == SLOT_FREE_ONE) |-> was_claimed)
  `SPS_COVER(c_slot_near, (m9_op_q != SLOT_NONE) && m9_near_q)
  `SPS_COVER(c_slot_hit10, (m8_op_q != SLOT_NONE) && m8_hit10_q)
  `SPS_COVER(c_slot_hit11, (m8_op_q != SLOT_NONE) && !m8_hit10_q && m8_hit11_q)
  `SPS_COVER(c_slot_overrun, overrun)
  `SPS_COVER(c_slot_word_free, (m9_op_q == SLOT_FREE_WORD) && (freed_mask != '0))

`ifdef SPS_ASSERTIONS_ON
  logic [CLAIM_W:0] count_before;

  assign count_before = (CLAIM_W + 1)'(count_old) + (CLAIM_W + 1)'(m11_inc_q);

  `SPS_ASSERT(a_slot_count_not_negative, m11_count_q |-> count_before >= (CLAIM_W + 1)'(m11_dec_q))

  // Ring size of the event in stage 11
  localparam int unsigned RING_DELAY = 5;

  logic [RING_LOG_W-1:0] ring_log_q[RING_DELAY];

  always_ff @(posedge clk_i) begin
    ring_log_q[0] <= ring_i.ring_log;
    for (int s = 1; s < RING_DELAY; s++) begin
      ring_log_q[s] <= ring_log_q[s-1];
    end
  end

  `SPS_ASSERT(a_slot_count_within_ring, m11_count_q |-> count_new <= CLAIM_W'(ring_size(
                                        ring_log_q[RING_DELAY-1])))

  slot_word_t               plane_shadow_q[SLOT_WORDS];
  logic       [CLAIM_W-1:0] count_shadow_q[ NUM_FLOWS];

  always_ff @(posedge clk_i) begin
    if (plane_wr) begin
      plane_shadow_q[plane_wr_addr] <= plane_wr_data;
    end
    if (count_wr) begin
      count_shadow_q[count_wr_addr] <= count_wr_data;
    end
  end

  slot_word_t               word_written;
  logic       [CLAIM_W-1:0] count_written;

  assign word_written  = ((m10_op_q != SLOT_NONE) && (m10_index_q == m9_slot_q[SLOT_W-1:BIT_W]))
                       ? m10_word_q : plane_shadow_q[m9_slot_q[SLOT_W-1:BIT_W]];
  assign count_written = (m12_write_q && (m12_flow_q == m11_flow_q)) ? m12_count_q
                       : count_shadow_q[m11_flow_q];

  `SPS_ASSERT(a_slot_plane_forwarding, (m9_op_q != SLOT_NONE) |-> (word == word_written))
  `SPS_ASSERT(a_slot_count_forwarding, m11_count_q |-> (count_old == count_written))
  `SPS_ASSERT(a_slot_claimed_flag, m12_write_q |-> claimed_q[m12_flow_q] == (m12_count_q != '0))
`endif

endmodule
