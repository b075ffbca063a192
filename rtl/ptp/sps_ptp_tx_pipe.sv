// =============================================================================
// sps_ptp_tx_pipe.sv : two-cycle beat pipeline with skid and reset abort
// =============================================================================

module sps_ptp_tx_pipe #(
    parameter int unsigned                 PAYLOAD_W     = 8,
    parameter logic        [PAYLOAD_W-1:0] ABORT_PAYLOAD = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Input
    input  logic                 s_valid_i,
    output logic                 s_ready_o,
    input  logic                 s_last_i,
    input  logic [PAYLOAD_W-1:0] s_payload_i,

    // Output register
    output logic                 m_valid_o,
    input  logic                 m_ready_i,
    output logic                 m_last_o,
    output logic [PAYLOAD_W-1:0] m_payload_o,

    // Middle stage, loaded into the output register when load_o is set
    output logic                 mid_last_o,
    output logic [PAYLOAD_W-1:0] mid_payload_o,
    output logic                 load_o,

    // End of the frame dropped after reset
    output logic drop_done_o
);

  `include "sps_assert.svh"

  typedef struct packed {
    logic                 last;
    logic [PAYLOAD_W-1:0] payload;
  } beat_t;

  // ===========================================================================
  // Input
  // ===========================================================================

  // Input ready is the output ready of the cycle before. A beat taken in a
  // cycle whose output stalls waits in the skid, and ready is then low until
  // the stall ends, so the skid never overflows.
  logic  ready_q;
  logic  drop_q;
  logic  abort_q;
  logic  drop_done_q;
  logic  accept;
  logic  store;
  logic  advance;
  beat_t in_beat;

  assign accept  = s_valid_i && ready_q;
  assign store   = accept && !drop_q;
  assign in_beat = '{last: s_last_i, payload: s_payload_i};

  // After reset the input is dropped up to and including the first last
  // beat, and the first output is one abort beat. A frame cut by the reset
  // thus ends in error at the MAC and is never joined to a later one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      drop_q      <= 1'b1;
      abort_q     <= 1'b1;
      drop_done_q <= 1'b0;
    end else begin
      ready_q     <= m_ready_i;
      abort_q     <= 1'b0;
      drop_done_q <= accept && drop_q && s_last_i;
      if (accept && s_last_i) begin
        drop_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Skid, middle and output stages
  // ===========================================================================

  logic  skid_valid_q;
  logic  mid_valid_q;
  logic  out_valid_q;
  beat_t skid_q;
  beat_t mid_q;
  beat_t out_q;

  assign advance = !out_valid_q || m_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      mid_valid_q  <= 1'b0;
      out_valid_q  <= 1'b0;
    end else if (abort_q) begin
      out_valid_q <= 1'b1;
    end else if (advance) begin
      out_valid_q  <= mid_valid_q;
      mid_valid_q  <= skid_valid_q || store;
      skid_valid_q <= 1'b0;
    end else if (!mid_valid_q) begin
      mid_valid_q <= store;
    end else if (store) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (abort_q) begin
      out_q <= '{last: 1'b1, payload: ABORT_PAYLOAD};
    end else if (advance) begin
      out_q <= mid_q;
      mid_q <= skid_valid_q ? skid_q : in_beat;
    end else if (!mid_valid_q) begin
      mid_q <= in_beat;
    end else if (store) begin
      skid_q <= in_beat;
    end
  end

  assign s_ready_o     = ready_q;
  assign m_valid_o     = out_valid_q;
  assign m_last_o      = out_q.last;
  assign m_payload_o   = out_q.payload;
  assign mid_last_o    = mid_q.last;
  assign mid_payload_o = mid_q.payload;
  assign load_o        = !abort_q && advance && mid_valid_q;
  assign drop_done_o   = drop_done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_skid_only_when_full, skid_valid_q |-> (mid_valid_q && out_valid_q && !ready_q))
  `SPS_ASSERT(a_skid_free_on_store, (store && !advance && mid_valid_q) |-> !skid_valid_q)
  `SPS_ASSERT(a_no_store_in_abort, abort_q |-> !accept)
  `SPS_ASSERT_KNOWN(a_valid_known, m_valid_o)
  `SPS_ASSERT_KNOWN(a_ready_known, s_ready_o)
  `SPS_ASSERT_HANDSHAKE(a_out, m_valid_o, m_ready_i, {m_last_o, m_payload_o})

  `SPS_COVER(c_skid_used, skid_valid_q && m_ready_i)
  `SPS_COVER(c_drop_ends, drop_done_q)

endmodule
