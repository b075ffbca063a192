// =============================================================================
// sps_ptp_servo_offset.sv : offset, its negation and threshold compares
// =============================================================================

module sps_ptp_servo_offset
  import sps_ptp_pkg::*;
#(
    parameter  int unsigned THRESHOLDS  = 4,
    localparam int unsigned THRESHOLD_W = 32,
    localparam int unsigned HALF_W      = CF_W / 2
) (
    input logic clk_i,

    // One bit per stage after the take
    input logic [3:1] stage_i,

    // Offset is minuend less subtrahend
    input logic [      CF_W-1:0]                  minuend_i,
    input logic [      CF_W-1:0]                  subtrahend_i,
    input logic [THRESHOLDS-1:0][THRESHOLD_W-1:0] threshold_i,

    // Low half from stage 2, the rest from stage 3, compares from stage 4
    output logic [    HALF_W-1:0] difference_low_o,
    output logic [      CF_W-1:0] difference_o,
    output logic [      CF_W-1:0] negation_o,
    output logic [THRESHOLDS-1:0] above_o,
    output logic [THRESHOLDS-1:0] below_o
);

  // ===========================================================================
  // Stages 1 and 2: offset (or delay less filter) and its negation
  // ===========================================================================

  logic [HALF_W:0] difference_low_q;
  logic [HALF_W:0] negation_low_q;
  logic [CF_W-1:0] difference_q;
  logic [CF_W-1:0] negation_q;

  always_ff @(posedge clk_i) begin
    if (stage_i[1]) begin
      difference_low_q <= {1'b0, minuend_i[HALF_W-1:0]} - {1'b0, subtrahend_i[HALF_W-1:0]};
      negation_low_q   <= {1'b0, subtrahend_i[HALF_W-1:0]} - {1'b0, minuend_i[HALF_W-1:0]};
    end
    if (stage_i[2]) begin
      difference_q <= {
        minuend_i[CF_W-1:HALF_W] - subtrahend_i[CF_W-1:HALF_W] - HALF_W'(difference_low_q[HALF_W]),
        difference_low_q[HALF_W-1:0]
      };
      negation_q <= {
        subtrahend_i[CF_W-1:HALF_W] - minuend_i[CF_W-1:HALF_W] - HALF_W'(negation_low_q[HALF_W]),
        negation_low_q[HALF_W-1:0]
      };
    end
  end

  // ===========================================================================
  // Stages 2 and 3: thresholds, x beyond t is (t - x < 0) or (x + t < 0)
  // ===========================================================================

  logic [THRESHOLDS-1:0] above_borrow_q;
  logic [THRESHOLDS-1:0] below_carry_q;
  logic [THRESHOLDS-1:0] above_q;
  logic [THRESHOLDS-1:0] below_q;
  logic [THRESHOLDS-1:0] above_borrow;
  logic [THRESHOLDS-1:0] below_carry;
  logic [THRESHOLDS-1:0] above;
  logic [THRESHOLDS-1:0] below;

  always_comb begin
    for (int t = 0; t < THRESHOLDS; t++) begin
      logic [HALF_W:0] above_low;
      logic [HALF_W:0] below_low;
      logic [HALF_W:0] above_high;
      logic [HALF_W:0] below_high;
      above_low = {1'b0, threshold_i[t][15:0], 16'b0} - {1'b0, difference_low_q[HALF_W-1:0]};
      below_low = {1'b0, difference_low_q[HALF_W-1:0]} + {1'b0, threshold_i[t][15:0], 16'b0};
      above_high = {17'b0, threshold_i[t][31:16]}
                 - {difference_q[CF_W-1], difference_q[CF_W-1:HALF_W]}
                 - (HALF_W + 1)'(above_borrow_q[t]);
      below_high = {difference_q[CF_W-1], difference_q[CF_W-1:HALF_W]}
                 + {17'b0, threshold_i[t][31:16]}
                 + (HALF_W + 1)'(below_carry_q[t]);
      above_borrow[t] = above_low[HALF_W];
      below_carry[t] = below_low[HALF_W];
      above[t] = above_high[HALF_W];
      below[t] = below_high[HALF_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_i[2]) begin
      above_borrow_q <= above_borrow;
      below_carry_q  <= below_carry;
    end
    if (stage_i[3]) begin
      above_q <= above;
      below_q <= below;
    end
  end

  assign difference_low_o = difference_low_q[HALF_W-1:0];
  assign difference_o     = difference_q;
  assign negation_o       = negation_q;
  assign above_o          = above_q;
  assign below_o          = below_q;

endmodule
