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
  localparam int unsigned SUM_W   = 48;
  localparam int unsigned CHUNK_W = 12;
  localparam int unsigned CHUNKS  = SUM_W / CHUNK_W;
  localparam int unsigned SHARE_W = 24;
  localparam int unsigned SEC_CHUNKS = SEC_W / CHUNK_W;

  // One second in 2^-16 ns. Its low 24 bits are zero, so the sum and both
  // normalized sums share their low chunk and its carry.
  localparam logic [SUM_W-1:0] SECOND = SUM_W'(64'd1_000_000_000 << TS_FRAC_W);
  // verilog_format: on

  typedef enum logic [1:0] {
    ADJ_NONE = 2'd0,
    ADJ_UP   = 2'd1,
    ADJ_DOWN = 2'd2
  } adjust_e;

  localparam int unsigned ADJUSTS = 3;

  // ===========================================================================
  // Correction and its normalized forms
  // ===========================================================================

  // The correction passes two registers, so a new value applies to the
  // stamps from the third cycle after it arrives, and the three forms
  // always change together. These registers and the sums below are loaded
  // in every cycle, in reset too, so the stamps are right from the first
  // cycle after a reset of two cycles or more.
  logic [        LAT_W-1:0] corr_in_q;
  logic [      SHARE_W-1:0] corr_low_q;
  logic [SUM_W-SHARE_W-1:0] corr_high_q[ADJUSTS];
  logic [        SUM_W-1:0] correction;
  logic [        SUM_W-1:0] offset     [ADJUSTS];
  logic [        SUM_W-1:0] constant   [ADJUSTS];

  assign correction       = {{(SUM_W - LAT_W) {corr_in_q[LAT_W-1]}}, corr_in_q};
  assign offset[ADJ_NONE] = '0;
  assign offset[ADJ_UP]   = SECOND;
  assign offset[ADJ_DOWN] = -SECOND;

  always_ff @(posedge clk_i) begin
    corr_in_q  <= correction_i;
    corr_low_q <= correction[SHARE_W-1:0];
    for (int adjust = 0; adjust < ADJUSTS; adjust++) begin
      corr_high_q[adjust] <= correction[SUM_W-1:SHARE_W] + offset[adjust][SUM_W-1:SHARE_W];
    end
  end

  always_comb begin
    for (int adjust = 0; adjust < ADJUSTS; adjust++) begin
      constant[adjust] = {corr_high_q[adjust], corr_low_q};
    end
  end

  // ===========================================================================
  // Sums in chunks, in the cycle before
  // ===========================================================================

  // Every chunk above the low one is added for both carries into it, so the
  // cycle of the stamp only selects.
  logic [SUM_W-1:0] tod_next;
  logic [CHUNK_W:0] low_next;
  logic [CHUNK_W:0] part_next[ADJUSTS][CHUNKS-1][2];

  assign tod_next = {
    (SUM_W - NS_W - TS_FRAC_W)'(0), time_next_i.tod.ns, time_next_i.tod.frac[FRAC_W-1-:TS_FRAC_W]
  };
  assign low_next = {1'b0, tod_next[CHUNK_W-1:0]} + {1'b0, constant[ADJ_NONE][CHUNK_W-1:0]};

  always_comb begin
    for (int adjust = 0; adjust < ADJUSTS; adjust++) begin
      for (int chunk = 1; chunk < CHUNKS; chunk++) begin
        for (int carry = 0; carry < 2; carry++) begin
          part_next[adjust][chunk-1][carry] = {1'b0, tod_next[CHUNK_W*chunk+:CHUNK_W]}
                                            + {1'b0, constant[adjust][CHUNK_W*chunk+:CHUNK_W]}
                                            + (CHUNK_W + 1)'(carry);
        end
      end
    end
  end

  logic [  CHUNK_W:0] low_q;
  logic [  CHUNK_W:0] part_q  [ADJUSTS][CHUNKS-1][2];
  logic [EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk_i) begin
    low_q   <= low_next;
    part_q  <= part_next;
    epoch_q <= time_next_i.epoch;
  end

  // Seconds and their chunks plus and minus one, with the chunks that pass
  // a carry or a borrow on
  logic [CHUNK_W-1:0] sec_chunk_q[SEC_CHUNKS];
  logic [CHUNK_W-1:0] sec_plus_q [SEC_CHUNKS];
  logic [CHUNK_W-1:0] sec_minus_q[SEC_CHUNKS];
  logic               sec_ones_q [SEC_CHUNKS];
  logic               sec_zeros_q[SEC_CHUNKS];

  always_ff @(posedge clk_i) begin
    for (int chunk = 0; chunk < SEC_CHUNKS; chunk++) begin
      sec_chunk_q[chunk] <= time_next_i.tod.sec[CHUNK_W*chunk+:CHUNK_W];
      sec_plus_q[chunk]  <= time_next_i.tod.sec[CHUNK_W*chunk+:CHUNK_W] + 1'b1;
      sec_minus_q[chunk] <= time_next_i.tod.sec[CHUNK_W*chunk+:CHUNK_W] - 1'b1;
      sec_ones_q[chunk]  <= (time_next_i.tod.sec[CHUNK_W*chunk+:CHUNK_W] == '1);
      sec_zeros_q[chunk] <= (time_next_i.tod.sec[CHUNK_W*chunk+:CHUNK_W] == '0);
    end
  end

  // ===========================================================================
  // Carry selects
  // ===========================================================================

  logic [SUM_W-1:0] sum[ADJUSTS];

  always_comb begin
    for (int adjust = 0; adjust < ADJUSTS; adjust++) begin
      logic carry;
      logic [CHUNK_W:0] part;
      carry = low_q[CHUNK_W];
      sum[adjust][CHUNK_W-1:0] = low_q[CHUNK_W-1:0];
      for (int chunk = 1; chunk < CHUNKS; chunk++) begin
        part = part_q[adjust][chunk-1][carry];
        sum[adjust][CHUNK_W*chunk+:CHUNK_W] = part[CHUNK_W-1:0];
        carry = part[CHUNK_W];
      end
    end
  end

  logic [SEC_W-1:0] sec_same;
  logic [SEC_W-1:0] sec_plus;
  logic [SEC_W-1:0] sec_minus;

  always_comb begin
    logic carry;
    logic borrow;
    carry  = 1'b1;
    borrow = 1'b1;
    for (int chunk = 0; chunk < SEC_CHUNKS; chunk++) begin
      sec_same[CHUNK_W*chunk+:CHUNK_W]  = sec_chunk_q[chunk];
      sec_plus[CHUNK_W*chunk+:CHUNK_W]  = carry ? sec_plus_q[chunk] : sec_chunk_q[chunk];
      sec_minus[CHUNK_W*chunk+:CHUNK_W] = borrow ? sec_minus_q[chunk] : sec_chunk_q[chunk];
      carry                             = carry && sec_ones_q[chunk];
      borrow                            = borrow && sec_zeros_q[chunk];
    end
  end

  // ===========================================================================
  // Normalization
  // ===========================================================================

  // The sum is below zero or at one second or more for at most one of the
  // two, because a correction is below 2^23 ns in magnitude.
  logic             under;
  logic             over;
  logic [SUM_W-1:0] value;
  logic [SEC_W-1:0] sec;

  assign under = sum[ADJ_NONE][SUM_W-1];
  assign over  = !sum[ADJ_DOWN][SUM_W-1];

  always_comb begin
    if (under) begin
      value = sum[ADJ_UP];
      sec   = sec_minus;
    end else if (over) begin
      value = sum[ADJ_DOWN];
      sec   = sec_plus;
    end else begin
      value = sum[ADJ_NONE];
      sec   = sec_same;
    end
  end

  // The stamp of cycle c is selected in cycle c, so the user registers it.
  assign stamp_o.sec  = sec;
  assign stamp_o.ns   = value[TS_FRAC_W+:NS_W];
  assign stamp_o.frac = value[TS_FRAC_W-1:0];
  assign epoch_o      = epoch_q;

  logic unused_value;

  assign unused_value = ^{
    value[SUM_W-1:NS_W+TS_FRAC_W],
    time_next_i.tod.frac[FRAC_W-TS_FRAC_W-1:0],
    part_q[ADJ_NONE][CHUNKS-2][0][CHUNK_W],
    part_q[ADJ_NONE][CHUNKS-2][1][CHUNK_W],
    part_q[ADJ_UP][CHUNKS-2][0][CHUNK_W],
    part_q[ADJ_UP][CHUNKS-2][1][CHUNK_W],
    part_q[ADJ_DOWN][CHUNKS-2][0][CHUNK_W],
    part_q[ADJ_DOWN][CHUNKS-2][1][CHUNK_W]
  };

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_one_adjust, !(under && over))
  `SPS_ASSERT(a_ns_range, stamp_o.ns < NS_PER_SEC)
  `SPS_ASSERT(a_value_positive, !value[SUM_W-1])

endmodule
