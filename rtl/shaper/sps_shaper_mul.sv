// =============================================================================
// sps_shaper_mul.sv : length times rate, one or two pipeline stages
// =============================================================================

module sps_shaper_mul
  import sps_pkg::*;
  import sps_shaper_pkg::*;
#(
  // Without the output register the sum of the partial products is left to
  // the caller's next adder, in the cycle after the operands
  parameter bit OUTPUT_REG = 1'b1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              valid_i,
  input  logic [ LEN_W-1:0] length_i,
  input  logic [RATE_W-1:0] rate_i,
  output logic              valid_o,
  output logic [PROD_W-1:0] product_o
);

  `include "sps_assert.svh"

  // Three 12 x 16 partial products
  localparam int unsigned PART_W  = 16;
  localparam int unsigned TOP_W   = RATE_W - 2 * PART_W;
  localparam int unsigned LATENCY = OUTPUT_REG ? 2 : 1;

  logic                    part_valid_q;
  logic [LEN_W+PART_W-1:0] low_q;
  logic [LEN_W+PART_W-1:0] mid_q;
  logic [ LEN_W+TOP_W-1:0] high_q;
  logic [      PROD_W-1:0] sum;

  // ===========================================================================
  // Partial products
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      low_q  <= (LEN_W + PART_W)'(length_i) * (LEN_W + PART_W)'(rate_i[PART_W-1:0]);
      mid_q  <= (LEN_W + PART_W)'(length_i) * (LEN_W + PART_W)'(rate_i[2*PART_W-1:PART_W]);
      high_q <= (LEN_W + TOP_W)'(length_i) * (LEN_W + TOP_W)'(rate_i[RATE_W-1:2*PART_W]);
    end
  end

  assign sum = PROD_W'(low_q) + (PROD_W'(mid_q) << PART_W) + (PROD_W'(high_q) << (2 * PART_W));

  // ===========================================================================
  // Sum
  // ===========================================================================

  if (OUTPUT_REG) begin : g_output_reg
    logic              sum_valid_q;
    logic [PROD_W-1:0] sum_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_valid_q <= 1'b0;
      end else begin
        sum_valid_q <= part_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (part_valid_q) begin
        sum_q <= sum;
      end
    end

    assign valid_o   = sum_valid_q;
    assign product_o = sum_q;
  end else begin : g_output_comb
    assign valid_o   = part_valid_q;
    assign product_o = sum;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_mul_operands_known, valid_i |-> !$isunknown({length_i, rate_i}))
  `SPS_ASSERT(a_mul_product_known, valid_o |-> !$isunknown(product_o))
  `SPS_ASSERT(a_mul_latency, valid_o == $past(valid_i, LATENCY))
  `SPS_ASSERT_KNOWN(a_mul_valid_known, valid_i)

endmodule
