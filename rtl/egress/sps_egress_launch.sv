// =============================================================================
// sps_egress_launch.sv : launch hold and transmit stream
// =============================================================================

module sps_egress_launch
  import sps_pkg::*;
  import sps_egress_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [TIME_W-1:0] now_i,

  // Committed beats
  input  logic              head_valid_i,
  input  buf_beat_t         head_beat_i,
  output logic              head_pop_o,

  // Transmit
  output logic [DATA_W-1:0] tx_tdata_o,
  output logic [KEEP_W-1:0] tx_tkeep_o,
  output logic              tx_tlast_o,
  output logic              tx_tvalid_o,
  input  logic              tx_tready_i,

  // Counter events
  output logic              cnt_valid_o,
  output egress_count_t     cnt_o
);

`include "sps_assert.svh"

  localparam int unsigned LOW_W  = 16;
  localparam int unsigned HIGH_W = TIME_W - LOW_W;

  // Relation of the upper time bits to a launch time
  typedef struct packed {
    logic greater;
    logic equal;
    logic equal_next;
  } high_cmp_t;

  function automatic high_cmp_t compare_high(input logic [HIGH_W-1:0] now_high,
                                             input logic [HIGH_W-1:0] now_high_next,
                                             input logic [HIGH_W-1:0] launch_high);
    high_cmp_t result;
    result.greater    = (now_high > launch_high);
    result.equal      = (now_high == launch_high);
    result.equal_next = (now_high_next == launch_high);
    return result;
  endfunction

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic              out_valid_q;
  logic [DATA_W-1:0] out_data_q;
  logic [KEEP_W-1:0] out_keep_q;
  logic              out_first_q;
  logic              out_last_q;
  launch_info_t      out_info_q;
  logic              transfer;
  logic              load;

  assign load       = !out_valid_q || transfer;
  assign head_pop_o = load && head_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= head_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop_o) begin
      out_data_q  <= head_beat_i.data;
      out_keep_q  <= {KEEP_W{1'b1}} >> (6'd63 - head_beat_i.last_byte);
      out_first_q <= head_beat_i.first;
      out_last_q  <= head_beat_i.last;
      out_info_q  <= head_beat_i.info;
    end
  end

  // ===========================================================================
  // Launch time
  // ===========================================================================

  // The upper 48 bits are compared a cycle ahead, for both the current and
  // the next first beat, and the lower 16 bits in the cycle itself. A carry
  // out of the lower bits since the last cycle selects the comparison
  // against the incremented upper bits. This is exact while now advances by
  // less than 2^16 ns per cycle.
  logic [HIGH_W-1:0] now_high;
  logic [HIGH_W-1:0] now_high_next;
  logic [LOW_W-1:0]  now_low;
  logic [LOW_W-1:0]  prev_low_q;
  logic [LOW_W-1:0]  launch_low;
  high_cmp_t         head_cmp;
  high_cmp_t         out_cmp;
  high_cmp_t         cmp_q;
  logic              wrapped;
  logic              greater_now;
  logic              equal_now;
  logic              due;
  logic              due_before;
  logic              gated;

  assign now_high      = now_i[TIME_W-1:LOW_W];
  assign now_low       = now_i[LOW_W-1:0];
  assign now_high_next = now_high + 1'b1;
  assign head_cmp      = compare_high(now_high, now_high_next,
                                      head_beat_i.info.launch_time[TIME_W-1:LOW_W]);
  assign out_cmp       = compare_high(now_high, now_high_next,
                                      out_info_q.launch_time[TIME_W-1:LOW_W]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q      <= '0;
      prev_low_q <= '0;
    end else begin
      cmp_q      <= load ? head_cmp : out_cmp;
      prev_low_q <= now_low;
    end
  end

  assign launch_low  = out_info_q.launch_time[LOW_W-1:0];
  assign wrapped     = (now_low < prev_low_q);
  assign greater_now = wrapped ? (cmp_q.greater || cmp_q.equal) : cmp_q.greater;
  assign equal_now   = wrapped ? cmp_q.equal_next : cmp_q.equal;
  assign due         = greater_now || (equal_now && (now_low >= launch_low));

  // Launch time already reached in the previous cycle
  assign due_before  = cmp_q.greater || (cmp_q.equal && (prev_low_q >= launch_low));

  assign gated       = out_first_q && out_info_q.hold;
  assign tx_tvalid_o = out_valid_q && (!gated || due);
  assign transfer    = tx_tvalid_o && tx_tready_i;
  assign tx_tdata_o  = out_data_q;
  assign tx_tkeep_o  = out_keep_q;
  assign tx_tlast_o  = out_last_q;

  // ===========================================================================
  // Counter event
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_valid_o <= 1'b0;
    end else begin
      cnt_valid_o <= transfer && out_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer && out_first_q) begin
      cnt_o.flow        <= out_info_q.flow;
      cnt_o.transmitted <= 1'b1;
      cnt_o.bytes       <= out_info_q.frame_bytes;
      cnt_o.late_launch <= out_info_q.hold && due_before;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef SPS_ASSERTIONS_ON
  logic                 in_frame_q;
  logic [BEATS_W-1:0]   frame_beat_q;
  logic [LEN_W:0]       frame_bytes_q;
  logic [TIME_W-1:0]    now_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q   <= 1'b0;
      frame_beat_q <= '0;
      now_prev_q   <= '0;
    end else begin
      now_prev_q <= now_i;
      if (transfer) begin
        in_frame_q   <= !tx_tlast_o;
        frame_beat_q <= tx_tlast_o ? '0 : frame_beat_q + 1'b1;
        if (out_first_q) begin
          frame_bytes_q <= out_info_q.frame_bytes;
        end
      end
    end
  end
`endif

  `SPS_ASSERT_HANDSHAKE(a_tx, tx_tvalid_o, tx_tready_i, {tx_tdata_o, tx_tkeep_o, tx_tlast_o})
  `SPS_ASSERT(a_tx_first, transfer |-> out_first_q == !in_frame_q)
  `SPS_ASSERT(a_tx_keep, tx_tvalid_o && !tx_tlast_o |-> &tx_tkeep_o)
  `SPS_ASSERT(a_tx_frame_length,
              transfer && tx_tlast_o && !out_first_q |->
              ((LEN_W + 1)'(frame_beat_q) << BEAT_SHIFT) + $countones(tx_tkeep_o) ==
              frame_bytes_q)
  `SPS_ASSERT(a_tx_single_beat,
              transfer && tx_tlast_o && out_first_q |->
              $countones(tx_tkeep_o) == out_info_q.frame_bytes)
  `SPS_ASSERT(a_tx_not_early,
              tx_tvalid_o && gated |-> now_i >= out_info_q.launch_time)
  `SPS_ASSERT(a_tx_due_exact,
              out_valid_q && gated |->
              due == (now_i >= out_info_q.launch_time) &&
              due_before == (now_prev_q >= out_info_q.launch_time))
  `SPS_ASSERT_KNOWN(a_tx_valid_known, tx_tvalid_o)
  `SPS_ASSERT_KNOWN(a_cnt_valid_known, cnt_valid_o)
  `SPS_COVER(c_tx_held, out_valid_q && gated && !due)
  `SPS_COVER(c_tx_late, cnt_valid_o && cnt_o.late_launch)

endmodule
