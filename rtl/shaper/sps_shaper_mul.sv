// =============================================================================
// sps_shaper_mul.sv : length times rate, two pipeline stages
// =============================================================================

module sps_shaper_mul
  import sps_pkg::*;
  import sps_shaper_pkg::*;
(
  input  logic              clk_i,
  input  logic [ LEN_W-1:0] length_i,
  input  logic [RATE_W-1:0] rate_i,
  output logic [PROD_W-1:0] product_o
);

  // Three 12 x 16 partial products, summed in the second stage
  localparam int unsigned PART_W = 16;
  localparam int unsigned TOP_W  = RATE_W - 2 * PART_W;

  logic [LEN_W+PART_W-1:0] low_q;
  logic [LEN_W+PART_W-1:0] mid_q;
  logic [ LEN_W+TOP_W-1:0] high_q;

  always_ff @(posedge clk_i) begin
    low_q     <= (LEN_W + PART_W)'(length_i) * (LEN_W + PART_W)'(rate_i[PART_W-1:0]);
    mid_q     <= (LEN_W + PART_W)'(length_i) * (LEN_W + PART_W)'(rate_i[2*PART_W-1:PART_W]);
    high_q    <= (LEN_W + TOP_W)'(length_i) * (LEN_W + TOP_W)'(rate_i[RATE_W-1:2*PART_W]);
    product_o <= PROD_W'(low_q) + (PROD_W'(mid_q) << PART_W) + (PROD_W'(high_q) << (2 * PART_W));
  end

endmodule
