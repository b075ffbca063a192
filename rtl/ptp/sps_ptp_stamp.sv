// =============================================================================
// sps_ptp_stamp.sv : time of each cycle plus a latency correction
// =============================================================================

module sps_ptp_stamp
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ptp_time_t             time_next_i,
    input logic      [LAT_W-1:0] correction_i,

    output ptp_ts_t               stamp_o,
    output logic    [EPOCH_W-1:0] epoch_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned SUM_W  = 48;
  localparam int unsigned LOW_W  = 20;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  // One second in 2^-16 ns. Its low 24 bits are zero, so the carry out of
  // the low part is the same for the sum and both normalized sums.
  localparam logic [SUM_W-1:0] SECOND = SUM_W'(64'd1_000_000_000 << TS_FRAC_W);
  // verilog_format: on

  typedef enum logic [1:0] {
    ADJ_NONE = 2'd0,
    ADJ_UP   = 2'd1,
    ADJ_DOWN = 2'd2
  } adjust_e;

  localparam int unsigned ADJUSTS = 3;

  // ===========================================================================
  // Sums, in the cycle before
  // ===========================================================================

  // The high part is added for both carries out of the low part, so the
  // cycle of the stamp only selects.
  logic [ SUM_W-1:0] tod_next;
  logic [ SUM_W-1:0] correction;
  logic [ SUM_W-1:0] offset     [ADJUSTS];
  logic [   LOW_W:0] low_next;
  logic [HIGH_W-1:0] high_next  [ADJUSTS] [2];

  assign tod_next = {
    (SUM_W - NS_W - TS_FRAC_W)'(0), time_next_i.tod.ns, time_next_i.tod.frac[FRAC_W-1-:TS_FRAC_W]
  };
  assign correction = {{(SUM_W - LAT_W) {correction_i[LAT_W-1]}}, correction_i};
  assign offset[ADJ_NONE] = '0;
  assign offset[ADJ_UP] = SECOND;
  assign offset[ADJ_DOWN] = -SECOND;
  assign low_next = {1'b0, tod_next[LOW_W-1:0]} + {1'b0, correction[LOW_W-1:0]};

  always_comb begin
    for (int adjust = 0; adjust < ADJUSTS; adjust++) begin
      for (int carry = 0; carry < 2; carry++) begin
        high_next[adjust][carry] = tod_next[SUM_W-1:LOW_W] + correction[SUM_W-1:LOW_W]
                                 + (offset[adjust][SUM_W-1:LOW_W] + HIGH_W'(carry));
      end
    end
  end

  logic [   LOW_W:0] low_q;
  logic [HIGH_W-1:0] high_q [ADJUSTS] [2];
  logic [ SEC_W-1:0] sec_q;
  logic [EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      high_q  <= '{default: '{default: '0}};
      sec_q   <= '0;
      epoch_q <= '0;
    end else begin
      low_q   <= low_next;
      high_q  <= high_next;
      sec_q   <= time_next_i.tod.sec;
      epoch_q <= time_next_i.epoch;
    end
  end

  // ===========================================================================
  // Normalization
  // ===========================================================================

  // The sum is below zero or at one second or more for at most one of the
  // two, because a correction is below 2^23 ns in magnitude.
  logic [HIGH_W-1:0] high  [ADJUSTS];
  logic              under;
  logic              over;
  logic [ SUM_W-1:0] value;
  logic [ SEC_W-1:0] sec;

  always_comb begin
    for (int adjust = 0; adjust < ADJUSTS; adjust++) begin
      high[adjust] = high_q[adjust][low_q[LOW_W]];
    end
  end

  assign under = high[ADJ_NONE][HIGH_W-1];
  assign over  = !high[ADJ_DOWN][HIGH_W-1];

  always_comb begin
    if (under) begin
      value = {high[ADJ_UP], low_q[LOW_W-1:0]};
      sec   = sec_q - 1'b1;
    end else if (over) begin
      value = {high[ADJ_DOWN], low_q[LOW_W-1:0]};
      sec   = sec_q + 1'b1;
    end else begin
      value = {high[ADJ_NONE], low_q[LOW_W-1:0]};
      sec   = sec_q;
    end
  end

  // The stamp of cycle c leaves the adders in cycle c, so the user
  // registers it.
  assign stamp_o.sec  = sec;
  assign stamp_o.ns   = value[TS_FRAC_W+:NS_W];
  assign stamp_o.frac = value[TS_FRAC_W-1:0];
  assign epoch_o      = epoch_q;

  logic unused_value;

  assign unused_value = ^{value[SUM_W-1:NS_W+TS_FRAC_W], time_next_i.tod.frac[FRAC_W-TS_FRAC_W-1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_one_adjust, !(under && over))
  `SPS_ASSERT(a_ns_range, stamp_o.ns < NS_PER_SEC)
  `SPS_ASSERT(a_value_positive, !value[SUM_W-1])

endmodule
