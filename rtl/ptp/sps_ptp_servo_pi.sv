// =============================================================================
// sps_ptp_servo_pi.sv : PI controller with saturation
// =============================================================================

module sps_ptp_servo_pi
  import sps_ptp_pkg::*;
#(
    parameter int unsigned GAIN_W  = 16,
    parameter int unsigned CHUNK_W = 16,
    parameter int unsigned SHIFT_W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Offset, lowest chunk first
    input logic               chunk_valid_i,
    input logic               chunk_first_i,
    input logic               chunk_last_i,
    input logic [CHUNK_W-1:0] chunk_i,

    input logic [    GAIN_W-1:0] kp_i,
    input logic [    GAIN_W-1:0] ki_i,
    input logic [   SHIFT_W-1:0] shift_i,
    input logic [FREQ_MAX_W-1:0] limit_i,
    input logic [    FREQ_W-1:0] integral_i,

    // New integral term, two cycles before the frequency word
    output logic              integral_valid_o,
    output logic [FREQ_W-1:0] integral_o,
    output logic              freq_valid_o,
    output logic [FREQ_W-1:0] freq_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned CHUNKS = CF_W / CHUNK_W;
  localparam int unsigned PRODUCT_W = GAIN_W + CHUNK_W + 2 + CHUNK_W * (CHUNKS - 1);

  // A term beyond 2^25 saturates the sum with any integral term of at most
  // 2^24, so both terms are clamped to 27 bits before the subtraction
  localparam int unsigned TERM_W = 27;
  localparam int unsigned SUM_W = TERM_W + 1;
  localparam int unsigned LIMIT_CMP_W = SUM_W + 1;

  // ===========================================================================
  // Products
  // ===========================================================================

  logic                 p_valid;
  logic                 q_valid;
  logic [PRODUCT_W-1:0] p_product;
  logic [PRODUCT_W-1:0] q_product;

  sps_ptp_servo_mul #(
      .GAIN_W (GAIN_W),
      .CHUNK_W(CHUNK_W),
      .CHUNKS (CHUNKS)
  ) u_p_mul (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chunk_valid_i  (chunk_valid_i),
      .chunk_first_i  (chunk_first_i),
      .chunk_last_i   (chunk_last_i),
      .chunk_i        (chunk_i),
      .gain_i         (kp_i),
      .product_valid_o(p_valid),
      .product_o      (p_product)
  );

  sps_ptp_servo_mul #(
      .GAIN_W (GAIN_W),
      .CHUNK_W(CHUNK_W),
      .CHUNKS (CHUNKS)
  ) u_q_mul (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chunk_valid_i  (chunk_valid_i),
      .chunk_first_i  (chunk_first_i),
      .chunk_last_i   (chunk_last_i),
      .chunk_i        (chunk_i),
      .gain_i         (ki_i),
      .product_valid_o(q_valid),
      .product_o      (q_product)
  );

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [TERM_W-1:0] shift_clamp(input logic [PRODUCT_W-1:0] product,
                                                    input logic [SHIFT_W-1:0] shift);
    logic signed [PRODUCT_W-1:0] shifted;
    logic        [   TERM_W-1:0] term;
    shifted = $signed(product) >>> shift;
    if ((shifted[PRODUCT_W-1:TERM_W-1] == '0) || (shifted[PRODUCT_W-1:TERM_W-1] == '1)) begin
      term = shifted[TERM_W-1:0];
    end else if (shifted[PRODUCT_W-1]) begin
      term = {1'b1, {(TERM_W - 1) {1'b0}}};
    end else begin
      term = {1'b0, {(TERM_W - 1) {1'b1}}};
    end
    return term;
  endfunction

  function automatic logic [FREQ_W-1:0] saturate(input logic [SUM_W-1:0] sum,
                                                 input logic [FREQ_MAX_W-1:0] limit);
    logic signed [LIMIT_CMP_W-1:0] wide;
    logic signed [LIMIT_CMP_W-1:0] bound;
    logic        [     FREQ_W-1:0] word;
    wide  = LIMIT_CMP_W'($signed(sum));
    bound = $signed({{(LIMIT_CMP_W - FREQ_MAX_W) {1'b0}}, limit});
    if (wide > bound) begin
      word = FREQ_W'(bound);
    end else if (wide < -bound) begin
      word = FREQ_W'(-bound);
    end else begin
      word = FREQ_W'(wide);
    end
    return word;
  endfunction

  // ===========================================================================
  // Terms after the gain shift, clamped
  // ===========================================================================

  logic              term_valid_q;
  logic [TERM_W-1:0] p_term_q;
  logic [TERM_W-1:0] q_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= q_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (q_valid) begin
      p_term_q <= shift_clamp(p_product, shift_i);
      q_term_q <= shift_clamp(q_product, shift_i);
    end
  end

  // ===========================================================================
  // Integral term
  // ===========================================================================

  logic             integral_sum_valid_q;
  logic [SUM_W-1:0] integral_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_sum_valid_q <= 1'b0;
    end else begin
      integral_sum_valid_q <= term_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_valid_q) begin
      integral_sum_q <= SUM_W'($signed(integral_i[SUM_W-1:0])) - SUM_W'($signed(q_term_q));
    end
  end

  logic [FREQ_W-1:0] integral;

  assign integral         = saturate(integral_sum_q, limit_i);
  assign integral_valid_o = integral_sum_valid_q;
  assign integral_o       = integral;

  // ===========================================================================
  // Frequency word
  // ===========================================================================

  logic             freq_sum_valid_q;
  logic [SUM_W-1:0] freq_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_sum_valid_q <= 1'b0;
    end else begin
      freq_sum_valid_q <= integral_sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (integral_sum_valid_q) begin
      freq_sum_q <= SUM_W'($signed(integral[SUM_W-1:0])) - SUM_W'($signed(p_term_q));
    end
  end

  assign freq_valid_o = freq_sum_valid_q;
  assign freq_o       = saturate(freq_sum_q, limit_i);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  `SPS_ASSERT(a_pi_products_together, p_valid == q_valid)
  `SPS_ASSERT(a_pi_integral_in_range,
              term_valid_q |-> ($signed(integral_i) <= $signed(FREQ_W'(FREQ_MAX_LIMIT)))
                            && ($signed(integral_i) >= -$signed(FREQ_W'(FREQ_MAX_LIMIT))))
  `SPS_ASSERT(a_pi_limit_range, term_valid_q |-> limit_i <= FREQ_MAX_LIMIT)

  // verilog_format: on

endmodule
