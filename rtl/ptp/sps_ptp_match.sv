// =============================================================================
// sps_ptp_match.sv : slave port message matcher
// =============================================================================

module sps_ptp_match
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ptp_match_cfg_t               cfg_i,
    input logic                         clear_i,
    input logic           [EPOCH_W-1:0] epoch_i,

    // Slave port's Sync, Follow_Up and Delay_Resp
    input logic     rx_valid_i,
    input ptp_msg_t rx_msg_i,

    // Slave port's Delay_Req
    input logic     tx_valid_i,
    input ptp_msg_t tx_msg_i,

    output logic        sample_valid_o,
    output ptp_sample_t sample_o,

    output ptp_match_events_t events_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned BODY_NS_W = 32;
  localparam int unsigned DIFF_NS_W = BODY_NS_W + 1;
  localparam int unsigned WHOLE_W = 35;
  localparam int unsigned HALF_W = CF_W / 2;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned LATENCY = 9;

  localparam logic [BODY_NS_W-1:0] BODY_NS_LIMIT = BODY_NS_W'(1_000_000_000);
  localparam logic signed [WHOLE_W-1:0] ONE_SEC = WHOLE_W'(1_000_000_000);
  localparam logic signed [WHOLE_W-1:0] TWO_SEC = WHOLE_W'(2_000_000_000);
  localparam logic signed [CF_W-1:0] NEAR_LIMIT = CF_W'(1) <<< 47;

  typedef enum logic {
    OP_SYNC  = 1'b0,
    OP_DELAY = 1'b1
  } op_kind_e;

  // Operands of one difference a - b - (first + second), see the sync and
  // delay samples: a is (sec, ns, frac16), b is (sec, ns)
  typedef struct packed {
    op_kind_e             kind;
    logic [SEC_W-1:0]     a_sec;
    logic [BODY_NS_W-1:0] a_ns;
    logic [TS_FRAC_W-1:0] a_frac;
    logic [SEC_W-1:0]     b_sec;
    logic [BODY_NS_W-1:0] b_ns;
    logic [CF_W-1:0]      first;
    logic [CF_W-1:0]      second;
    logic [EPOCH_W-1:0]   epoch;
  } operands_t;

  // ===========================================================================
  // Input stage: acceptance against the configuration of the arrival cycle
  // ===========================================================================

  logic [EPOCH_W-1:0] epoch_q;
  logic               flush;
  logic               rx_accept;
  logic               tx_accept;

  assign flush = clear_i || (epoch_i != epoch_q);
  assign rx_accept = rx_valid_i
                  && (rx_msg_i.domain == cfg_i.domain)
                  && (rx_msg_i.source_port == cfg_i.parent_port);
  assign tx_accept = tx_valid_i
                  && (tx_msg_i.msg_type == MSG_DELAY_REQ)
                  && (tx_msg_i.domain == cfg_i.domain);

  logic                    in_flush_q;
  logic                    in_sync_q;
  logic                    in_follow_q;
  logic                    in_resp_q;
  logic                    in_own_q;
  logic                    in_bad_origin_q;
  logic                    in_rx_stale_q;
  logic                    in_req_q;
  logic                    in_tx_stale_q;
  logic                    in_two_step_q;
  logic    [     CF_W-1:0] in_correction_q;
  logic    [    SEQ_W-1:0] in_seq_q;
  logic    [    SEC_W-1:0] in_body_sec_q;
  logic    [BODY_NS_W-1:0] in_body_ns_q;
  ptp_ts_t                 in_stamp_q;
  logic    [  EPOCH_W-1:0] in_epoch_q;
  logic    [    SEQ_W-1:0] in_req_seq_q;
  ptp_ts_t                 in_req_stamp_q;
  logic    [  EPOCH_W-1:0] in_req_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q       <= '0;
      in_flush_q    <= 1'b0;
      in_sync_q     <= 1'b0;
      in_follow_q   <= 1'b0;
      in_resp_q     <= 1'b0;
      in_rx_stale_q <= 1'b0;
      in_req_q      <= 1'b0;
      in_tx_stale_q <= 1'b0;
    end else begin
      epoch_q       <= epoch_i;
      in_flush_q    <= flush;
      in_sync_q     <= rx_accept && (rx_msg_i.msg_type == MSG_SYNC) && (rx_msg_i.epoch == epoch_i);
      in_follow_q   <= rx_accept && (rx_msg_i.msg_type == MSG_FOLLOW_UP);
      in_resp_q     <= rx_accept && (rx_msg_i.msg_type == MSG_DELAY_RESP);
      in_rx_stale_q <= rx_accept && (rx_msg_i.msg_type == MSG_SYNC) && (rx_msg_i.epoch != epoch_i);
      in_req_q      <= tx_accept && (tx_msg_i.epoch == epoch_i);
      in_tx_stale_q <= tx_accept && (tx_msg_i.epoch != epoch_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_valid_i) begin
      in_own_q        <= rx_msg_i.requesting_port == cfg_i.own_port;
      in_bad_origin_q <= rx_msg_i.body_ns >= BODY_NS_LIMIT;
      in_two_step_q   <= rx_msg_i.two_step;
      in_correction_q <= rx_msg_i.correction;
      in_seq_q        <= rx_msg_i.seq_id;
      in_body_sec_q   <= rx_msg_i.body_sec;
      in_body_ns_q    <= rx_msg_i.body_ns;
      in_stamp_q      <= rx_msg_i.stamp;
      in_epoch_q      <= rx_msg_i.epoch;
    end
    if (tx_valid_i) begin
      in_req_seq_q   <= tx_msg_i.seq_id;
      in_req_stamp_q <= tx_msg_i.stamp;
      in_req_epoch_q <= tx_msg_i.epoch;
    end
  end

  // ===========================================================================
  // Pairing
  // ===========================================================================

  logic                  sync_wait_q;
  logic    [  SEQ_W-1:0] sync_seq_q;
  ptp_ts_t               sync_stamp_q;
  logic    [   CF_W-1:0] sync_correction_q;
  logic    [EPOCH_W-1:0] sync_epoch_q;

  logic                  req_wait_q;
  logic    [  SEQ_W-1:0] req_seq_q;
  ptp_ts_t               req_stamp_q;
  logic    [EPOCH_W-1:0] req_epoch_q;

  // A flush of the arrival cycle comes before the message of that cycle
  logic                  sync_waiting;
  logic                  req_waiting;
  logic                  follow_match;
  logic                  resp_match;
  logic                  one_step;
  logic                  complete;
  logic                  bad_origin;

  assign sync_waiting = sync_wait_q && !in_flush_q;
  assign req_waiting  = req_wait_q && !in_flush_q;
  assign follow_match = in_follow_q && sync_waiting && (in_seq_q == sync_seq_q);
  assign resp_match   = in_resp_q && in_own_q && req_waiting && (in_seq_q == req_seq_q);
  assign one_step     = in_sync_q && !in_two_step_q;
  assign complete     = (one_step || follow_match) && !in_bad_origin_q;
  assign bad_origin   = (one_step || follow_match) && in_bad_origin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_wait_q <= 1'b0;
      req_wait_q  <= 1'b0;
    end else begin
      if (in_sync_q) begin
        sync_wait_q <= in_two_step_q;
      end else if (follow_match) begin
        sync_wait_q <= 1'b0;
      end else begin
        sync_wait_q <= sync_waiting;
      end

      if (in_req_q) begin
        req_wait_q <= 1'b1;
      end else if (resp_match) begin
        req_wait_q <= 1'b0;
      end else begin
        req_wait_q <= req_waiting;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_sync_q && in_two_step_q) begin
      sync_seq_q        <= in_seq_q;
      sync_stamp_q      <= in_stamp_q;
      sync_correction_q <= in_correction_q;
      sync_epoch_q      <= in_epoch_q;
    end
    if (in_req_q) begin
      req_seq_q   <= in_req_seq_q;
      req_stamp_q <= in_req_stamp_q;
      req_epoch_q <= in_req_epoch_q;
    end
  end

  // Operands of the completed pair
  operands_t operands;

  always_comb begin
    operands = '0;
    if (resp_match) begin
      operands.kind   = OP_DELAY;
      operands.a_sec  = in_body_sec_q;
      operands.a_ns   = in_body_ns_q;
      operands.b_sec  = req_stamp_q.sec;
      operands.b_ns   = BODY_NS_W'(req_stamp_q.ns);
      operands.first  = in_correction_q;
      operands.second = CF_W'(req_stamp_q.frac);
      operands.epoch  = req_epoch_q;
    end else if (follow_match) begin
      operands.kind   = OP_SYNC;
      operands.a_sec  = sync_stamp_q.sec;
      operands.a_ns   = BODY_NS_W'(sync_stamp_q.ns);
      operands.a_frac = sync_stamp_q.frac;
      operands.b_sec  = in_body_sec_q;
      operands.b_ns   = in_body_ns_q;
      operands.first  = sync_correction_q;
      operands.second = in_correction_q;
      operands.epoch  = sync_epoch_q;
    end else begin
      operands.kind   = OP_SYNC;
      operands.a_sec  = in_stamp_q.sec;
      operands.a_ns   = BODY_NS_W'(in_stamp_q.ns);
      operands.a_frac = in_stamp_q.frac;
      operands.b_sec  = in_body_sec_q;
      operands.b_ns   = in_body_ns_q;
      operands.first  = in_correction_q;
      operands.epoch  = in_epoch_q;
    end
  end

  // ===========================================================================
  // Difference, stage 1: seconds, ns and the sum of the corrections' low half
  // ===========================================================================

  // A clear discards every pair still in the pipeline, down to the sample
  // that leaves in its own cycle, so that no sample of the old parent
  // reaches the servo after it

  logic      s1_valid_q;
  logic      s1_flush_q;
  operands_t s1_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_flush_q <= 1'b0;
    end else begin
      s1_valid_q <= (complete || resp_match) && !clear_i;
      s1_flush_q <= in_flush_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (complete || resp_match) begin
      s1_op_q <= operands;
    end
  end

  logic                        s2_valid_q;
  logic                        s2_flush_q;
  op_kind_e                    s2_kind_q;
  logic        [  EPOCH_W-1:0] s2_epoch_q;
  logic        [    SEC_W-1:0] s2_sec_q;
  logic signed [DIFF_NS_W-1:0] s2_ns_q;
  logic        [TS_FRAC_W-1:0] s2_frac_q;
  logic        [     HALF_W:0] s2_extra_low_q;
  logic        [   HALF_W-1:0] s2_first_high_q;
  logic        [   HALF_W-1:0] s2_second_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_flush_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !clear_i;
      s2_flush_q <= s1_flush_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_kind_q        <= s1_op_q.kind;
      s2_epoch_q       <= s1_op_q.epoch;
      s2_sec_q         <= s1_op_q.a_sec - s1_op_q.b_sec;
      s2_ns_q          <= $signed({1'b0, s1_op_q.a_ns}) - $signed({1'b0, s1_op_q.b_ns});
      s2_frac_q        <= s1_op_q.a_frac;
      s2_extra_low_q   <= {1'b0, s1_op_q.first[HALF_W-1:0]} + {1'b0, s1_op_q.second[HALF_W-1:0]};
      s2_first_high_q  <= s1_op_q.first[CF_W-1:HALF_W];
      s2_second_high_q <= s1_op_q.second[CF_W-1:HALF_W];
    end
  end

  // ===========================================================================
  // Stage 2: whole seconds folded into the ns, far value normalized
  // ===========================================================================

  // Every candidate sum is formed and the seconds pick one, so that no adder
  // waits for the range decode
  logic signed [WHOLE_W-1:0] ns_wide;
  logic signed [WHOLE_W-1:0] whole;
  logic                      near_sec;
  logic                      ns_negative;

  assign ns_wide     = WHOLE_W'(s2_ns_q);
  assign ns_negative = s2_ns_q[DIFF_NS_W-1];

  always_comb begin
    near_sec = 1'b1;
    unique case ($signed(
        s2_sec_q
    ))
      -48'sd2: whole = ns_wide - TWO_SEC;
      -48'sd1: whole = ns_wide - ONE_SEC;
      48'sd0:  whole = ns_wide;
      48'sd1:  whole = ns_wide + ONE_SEC;
      48'sd2:  whole = ns_wide + TWO_SEC;
      default: begin
        whole    = ns_wide;
        near_sec = 1'b0;
      end
    endcase
  end

  logic                        s3_valid_q;
  logic                        s3_flush_q;
  op_kind_e                    s3_kind_q;
  logic        [  EPOCH_W-1:0] s3_epoch_q;
  logic                        s3_near_sec_q;
  logic signed [  WHOLE_W-1:0] s3_whole_q;
  logic        [TS_FRAC_W-1:0] s3_frac_q;
  logic        [     CF_W-1:0] s3_extra_q;
  logic        [    SEC_W-1:0] s3_far_sec_q;
  logic        [     NS_W-1:0] s3_far_ns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_flush_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !clear_i;
      s3_flush_q <= s2_flush_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_kind_q <= s2_kind_q;
      s3_epoch_q <= s2_epoch_q;
      s3_near_sec_q <= near_sec;
      s3_whole_q <= whole;
      s3_frac_q <= s2_frac_q;
      s3_extra_q <= {
        s2_first_high_q + s2_second_high_q + HALF_W'(s2_extra_low_q[HALF_W]),
        s2_extra_low_q[HALF_W-1:0]
      };
      s3_far_sec_q <= ns_negative ? s2_sec_q - 1'b1 : s2_sec_q;
      s3_far_ns_q <= NS_W'(ns_negative ? ns_wide + ONE_SEC : ns_wide);
    end
  end

  // ===========================================================================
  // Stages 3 and 4: 48.16 value less the corrections, low then high half
  // ===========================================================================

  logic [CF_W-1:0] scaled;

  assign scaled = {{(CF_W - WHOLE_W - TS_FRAC_W) {s3_whole_q[WHOLE_W-1]}}, s3_whole_q, s3_frac_q};

  logic                   s4_valid_q;
  logic                   s4_flush_q;
  op_kind_e               s4_kind_q;
  logic     [EPOCH_W-1:0] s4_epoch_q;
  logic                   s4_near_sec_q;
  logic     [   HALF_W:0] s4_low_q;
  logic     [ HALF_W-1:0] s4_scaled_high_q;
  logic     [ HALF_W-1:0] s4_extra_high_q;
  logic     [  SEC_W-1:0] s4_far_sec_q;
  logic     [   NS_W-1:0] s4_far_ns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_flush_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q && !clear_i;
      s4_flush_q <= s3_flush_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_kind_q        <= s3_kind_q;
      s4_epoch_q       <= s3_epoch_q;
      s4_near_sec_q    <= s3_near_sec_q;
      s4_low_q         <= {1'b0, scaled[HALF_W-1:0]} - {1'b0, s3_extra_q[HALF_W-1:0]};
      s4_scaled_high_q <= scaled[CF_W-1:HALF_W];
      s4_extra_high_q  <= s3_extra_q[CF_W-1:HALF_W];
      s4_far_sec_q     <= s3_far_sec_q;
      s4_far_ns_q      <= s3_far_ns_q;
    end
  end

  logic                   s5_valid_q;
  logic                   s5_flush_q;
  op_kind_e               s5_kind_q;
  logic     [EPOCH_W-1:0] s5_epoch_q;
  logic                   s5_near_sec_q;
  logic     [   CF_W-1:0] s5_value_q;
  logic     [  SEC_W-1:0] s5_far_sec_q;
  logic     [   NS_W-1:0] s5_far_ns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_flush_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q && !clear_i;
      s5_flush_q <= s4_flush_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_kind_q <= s4_kind_q;
      s5_epoch_q <= s4_epoch_q;
      s5_near_sec_q <= s4_near_sec_q;
      s5_value_q <= {
        s4_scaled_high_q - s4_extra_high_q - HALF_W'(s4_low_q[HALF_W]), s4_low_q[HALF_W-1:0]
      };
      s5_far_sec_q <= s4_far_sec_q;
      s5_far_ns_q <= s4_far_ns_q;
    end
  end

  // ===========================================================================
  // Stage 5: near or far, last sync sample
  // ===========================================================================

  logic            near;
  logic            last_avail;
  logic            last_valid_q;
  logic [CF_W-1:0] last_value_q;
  logic            sync_out;
  logic            delay_out;
  logic            no_sync;

  assign near = s5_near_sec_q && ($signed(
      s5_value_q
  ) < NEAR_LIMIT) && ($signed(
      s5_value_q
  ) >= -NEAR_LIMIT);
  assign last_avail = last_valid_q && !s5_flush_q;
  assign sync_out = s5_valid_q && (s5_kind_q == OP_SYNC);
  assign delay_out = s5_valid_q && (s5_kind_q == OP_DELAY) && last_avail;
  assign no_sync = s5_valid_q && (s5_kind_q == OP_DELAY) && !last_avail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else if (sync_out) begin
      last_valid_q <= near;
    end else begin
      last_valid_q <= last_avail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sync_out && near) begin
      last_value_q <= s5_value_q;
    end
  end

  logic                   s6_valid_q;
  logic                   s6_sum_q;
  ptp_sample_t            s6_sample_q;
  logic        [CF_W-1:0] s6_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
      s6_sum_q   <= 1'b0;
    end else begin
      s6_valid_q <= (sync_out || delay_out) && !clear_i;
      s6_sum_q   <= delay_out && near;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sync_out || delay_out) begin
      s6_sample_q.kind    <= (s5_kind_q == OP_DELAY) ? SAMPLE_DELAY : SAMPLE_SYNC;
      s6_sample_q.far     <= !near;
      s6_sample_q.value   <= near ? s5_value_q : '0;
      s6_sample_q.far_sec <= (sync_out && !near) ? s5_far_sec_q : '0;
      s6_sample_q.far_ns  <= (sync_out && !near) ? s5_far_ns_q : '0;
      s6_sample_q.epoch   <= s5_epoch_q;
      s6_last_q           <= last_value_q;
    end
  end

  // ===========================================================================
  // Stages 6 and 7: delay as the mean of the sync and the response
  // ===========================================================================

  logic                     s7_valid_q;
  logic                     s7_sum_q;
  ptp_sample_t              s7_sample_q;
  logic        [  HALF_W:0] s7_low_q;
  logic        [HALF_W-1:0] s7_last_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
      s7_sum_q   <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q && !clear_i;
      s7_sum_q   <= s6_sum_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_sample_q    <= s6_sample_q;
      s7_low_q       <= {1'b0, s6_last_q[HALF_W-1:0]} + {1'b0, s6_sample_q.value[HALF_W-1:0]};
      s7_last_high_q <= s6_last_q[CF_W-1:HALF_W];
    end
  end

  // Sum in 65 bits, halved
  logic [HALF_W:0] sum_high;

  assign sum_high = {s7_last_high_q[HALF_W-1], s7_last_high_q}
                  + {s7_sample_q.value[CF_W-1], s7_sample_q.value[CF_W-1:HALF_W]}
                  + (HALF_W + 1)'(s7_low_q[HALF_W]);

  ptp_sample_t sample_q;
  logic        sample_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= s7_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s7_valid_q) begin
      sample_q <= s7_sample_q;
      if (s7_sum_q) begin
        sample_q.value <= {sum_high, s7_low_q[HALF_W-1:1]};
      end
    end
  end

  assign sample_valid_o = sample_valid_q && !clear_i;
  assign sample_o       = sample_q;

  // ===========================================================================
  // Events
  // ===========================================================================

  ptp_match_events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.sync_replaced        <= in_sync_q && sync_waiting;
      events_q.follow_up_unmatched  <= in_follow_q && !follow_match;
      events_q.delay_resp_unmatched <= in_resp_q && !resp_match;
      events_q.delay_resp_no_sync   <= no_sync && !clear_i;
      events_q.stale_epoch          <= 2'(in_rx_stale_q) + 2'(in_tx_stale_q);
      events_q.sync_sample          <= s7_valid_q && !clear_i && (s7_sample_q.kind == SAMPLE_SYNC);
      events_q.delay_sample         <= s7_valid_q && !clear_i && (s7_sample_q.kind == SAMPLE_DELAY);
      events_q.bad_origin           <= bad_origin;
    end
  end

  always_comb begin
    events_o              = events_q;
    events_o.sync_sample  = events_q.sync_sample && !clear_i;
    events_o.delay_sample = events_q.delay_sample && !clear_i;
  end

  // The slave port is filtered by the top; its write only clears
  logic unused_config;

  assign unused_config = ^cfg_i.slave_port;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  `SPS_ASSERT_KNOWN(a_match_rx_valid_known, rx_valid_i)
  `SPS_ASSERT_KNOWN(a_match_tx_valid_known, tx_valid_i)
  `SPS_ASSERT_KNOWN(a_match_clear_known, clear_i)
  `SPS_ASSERT_KNOWN(a_match_epoch_known, epoch_i)
  `SPS_ASSERT(a_match_rx_known, rx_valid_i |-> !$isunknown(rx_msg_i))
  `SPS_ASSERT(a_match_tx_known, tx_valid_i |-> !$isunknown(tx_msg_i))
  `SPS_ASSERT(a_match_sample_known, sample_valid_o |-> !$isunknown(sample_o))
  `SPS_ASSERT(a_match_clear_drains, clear_i |=> !sample_valid_o [* (LATENCY - 1)])
  `SPS_ASSERT(a_match_near_range,
              sample_valid_o && !sample_o.far |-> ($signed(sample_o.value) < NEAR_LIMIT)
                                                 && ($signed(sample_o.value) >= -NEAR_LIMIT))
  `SPS_ASSERT(a_match_far_ns_range,
              sample_valid_o && sample_o.far && (sample_o.kind == SAMPLE_SYNC)
              |-> sample_o.far_ns < NS_PER_SEC)
  `SPS_ASSERT(a_match_pairs_one_epoch,
              follow_match |-> (sync_epoch_q == epoch_q) && (in_seq_q == sync_seq_q))
  `SPS_ASSERT(a_match_response_one_epoch,
              resp_match |-> (req_epoch_q == epoch_q) && (in_seq_q == req_seq_q))

  // verilog_format: on

endmodule
