// =============================================================================
// sps_ptp_servo_mul.sv : gain times offset, 16 bits per cycle
// =============================================================================

module sps_ptp_servo_mul #(
    parameter  int unsigned GAIN_W    = 16,
    parameter  int unsigned CHUNK_W   = 16,
    parameter  int unsigned CHUNKS    = 4,
    localparam int unsigned PART_W    = GAIN_W + CHUNK_W + 2,
    localparam int unsigned LOW_W     = CHUNK_W * (CHUNKS - 1),
    localparam int unsigned PRODUCT_W = PART_W + LOW_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Operand, lowest chunk first; the last chunk is signed
    input logic               chunk_valid_i,
    input logic               chunk_first_i,
    input logic               chunk_last_i,
    input logic [CHUNK_W-1:0] chunk_i,
    input logic [ GAIN_W-1:0] gain_i,

    // Exact signed product, the cycle after the last partial sum
    output logic                 product_valid_o,
    output logic [PRODUCT_W-1:0] product_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Partial products
  // ===========================================================================

  logic        [GAIN_W-1:0] gain_q;
  logic        [GAIN_W-1:0] gain;
  logic signed [  GAIN_W:0] gain_signed;
  logic signed [ CHUNK_W:0] chunk_signed;

  // The gain of the first chunk holds for the whole operand
  assign gain         = chunk_first_i ? gain_i : gain_q;
  assign gain_signed  = $signed({1'b0, gain});
  assign chunk_signed = $signed({chunk_last_i && chunk_i[CHUNK_W-1], chunk_i});

  logic                     part_valid_q;
  logic                     part_first_q;
  logic                     part_last_q;
  logic signed [PART_W-1:0] part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_first_q <= 1'b0;
      part_last_q  <= 1'b0;
    end else begin
      part_valid_q <= chunk_valid_i;
      part_first_q <= chunk_valid_i && chunk_first_i;
      part_last_q  <= chunk_valid_i && chunk_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_valid_i) begin
      gain_q <= gain;
      part_q <= PART_W'(gain_signed * chunk_signed);
    end
  end

  // ===========================================================================
  // Sum, retiring the low chunk of each partial sum
  // ===========================================================================

  logic signed [PART_W-1:0] sum_q;
  logic        [ LOW_W-1:0] low_q;
  logic                     product_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= part_valid_q && part_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      if (part_first_q) begin
        sum_q <= part_q;
      end else begin
        sum_q <= (sum_q >>> CHUNK_W) + part_q;
        low_q <= {sum_q[CHUNK_W-1:0], low_q[LOW_W-1:CHUNK_W]};
      end
    end
  end

  assign product_valid_o = product_valid_q;
  assign product_o       = {sum_q, low_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  localparam int unsigned COUNT_W = $clog2(CHUNKS + 1);

  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (chunk_valid_i) begin
      count_q <= chunk_last_i ? '0 : (chunk_first_i ? COUNT_W'(1) : count_q + 1'b1);
    end
  end

  // verilog_format: off
  `SPS_ASSERT_KNOWN(a_mul_valid_known, chunk_valid_i)
  `SPS_ASSERT(a_mul_chunk_known,
              chunk_valid_i |-> !$isunknown({chunk_first_i, chunk_last_i, chunk_i}))
  `SPS_ASSERT(a_mul_first_at_start, chunk_valid_i && (count_q == '0) |-> chunk_first_i)
  `SPS_ASSERT(a_mul_last_at_end,
              chunk_valid_i |-> chunk_last_i == (count_q == COUNT_W'(CHUNKS - 1)))
  `SPS_ASSERT(a_mul_product_known, product_valid_o |-> !$isunknown(product_o))

  // verilog_format: on

endmodule
