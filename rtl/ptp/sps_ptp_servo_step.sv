// =============================================================================
// sps_ptp_servo_step.sv : normalized step from a 48.16 or far value
// =============================================================================

module sps_ptp_servo_step
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Far sample: step by -(sec, ns)
    input logic             far_load_i,
    input logic [SEC_W-1:0] far_sec_i,
    input logic [ NS_W-1:0] far_ns_i,

    // Near sample: step by value, the negated offset in 48.16 ns
    input logic            near_load_i,
    input logic [CF_W-1:0] value_i,

    // Step, from the cycle after near_load_i
    input  logic              far_i,
    output logic [ SEC_W-1:0] sec_o,
    output logic [  NS_W-1:0] ns_o,
    output logic [FRAC_W-1:0] frac_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Seconds of a near step
  // ===========================================================================

  // -offset lies in (-2^31, 6.45 x 10^9) ns, so the seconds run from -3 to 6
  localparam int SEC_MIN = -3;
  localparam int SEC_MAX = 6;
  localparam int unsigned BOUNDS = SEC_MAX - SEC_MIN;
  localparam int unsigned WHOLE_W = 35;
  localparam int unsigned COUNT_W = $clog2(BOUNDS + 1);

  localparam logic [NS_W-1:0] NS_LIMIT = NS_PER_SEC;

  typedef logic signed [WHOLE_W-1:0] whole_t;

  function automatic whole_t seconds_in_ns(input int sec);
    return whole_t'(sec) * whole_t'(1_000_000_000);
  endfunction

  logic signed [ CF_W-17:0] whole;
  logic        [BOUNDS-1:0] above;

  assign whole = $signed(value_i[CF_W-1:16]);

  // Bound k holds when the ns are at least (SEC_MIN + 1 + k) seconds
  always_comb begin
    for (int k = 0; k < BOUNDS; k++) begin
      above[k] = whole >= (CF_W - 16)'(seconds_in_ns(SEC_MIN + 1 + k));
    end
  end

  logic   [   BOUNDS-1:0] above_q;
  whole_t                 whole_q;
  logic   [TS_FRAC_W-1:0] frac_q;

  always_ff @(posedge clk_i) begin
    if (near_load_i) begin
      above_q <= above;
      whole_q <= whole_t'(whole);
      frac_q  <= value_i[15:0];
    end
  end

  // The bounds are a thermometer code, so their count is the seconds
  logic        [COUNT_W-1:0] count;
  logic signed [  SEC_W-1:0] near_sec;
  whole_t                    near_base;
  whole_t                    near_ns;

  always_comb begin
    count = '0;
    for (int k = 0; k < BOUNDS; k++) begin
      count = count + COUNT_W'(above_q[k]);
    end
  end

  always_comb begin
    near_base = seconds_in_ns(SEC_MIN);
    for (int k = 0; k < BOUNDS; k++) begin
      if (above_q[k]) begin
        near_base = seconds_in_ns(SEC_MIN + 1 + k);
      end
    end
  end

  assign near_sec = SEC_W'(SEC_MIN) + SEC_W'(count);
  assign near_ns  = whole_q - near_base;

  // ===========================================================================
  // Far step
  // ===========================================================================

  logic [SEC_W-1:0] far_negated_q;
  logic [SEC_W-1:0] far_inverted_q;
  logic [ NS_W-1:0] far_ns_q;
  logic             far_whole_q;

  always_ff @(posedge clk_i) begin
    if (far_load_i) begin
      far_negated_q  <= -far_sec_i;
      far_inverted_q <= ~far_sec_i;
      far_ns_q       <= NS_LIMIT - far_ns_i;
      far_whole_q    <= far_ns_i == '0;
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  always_comb begin
    if (far_i) begin
      sec_o  = far_whole_q ? far_negated_q : far_inverted_q;
      ns_o   = far_whole_q ? '0 : far_ns_q;
      frac_o = '0;
    end else begin
      sec_o  = near_sec;
      ns_o   = near_ns[NS_W-1:0];
      frac_o = {frac_q, {(FRAC_W - TS_FRAC_W) {1'b0}}};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic near_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_q <= 1'b0;
    end else begin
      near_q <= near_load_i;
    end
  end

  // verilog_format: off
  `SPS_ASSERT(a_step_value_range,
              near_load_i |-> ($signed(whole) >= -(48'sd1 <<< 31))
                           && ($signed(whole) < 48'sd6_500_000_000))
  `SPS_ASSERT(a_step_thermometer, near_q |-> ((above_q + 1'b1) & above_q) == '0)
  `SPS_ASSERT(a_step_near_ns, near_q && !far_i |-> (near_ns >= 0) && (near_ns < whole_t'(NS_LIMIT)))
  `SPS_ASSERT(a_step_far_ns, far_load_i |-> far_ns_i < NS_LIMIT)

  // verilog_format: on

endmodule
