// =============================================================================
// sps_ptp_perout.sv : periodic output at target times of the ToD
// =============================================================================

module sps_ptp_perout
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ptp_perout_cfg_t cfg_i,
    input logic            arm_i,
    input logic            disarm_i,

    // Set or step accepted in this cycle
    input logic jump_i,

    // A set or step is on its way and the next ToD may not yet show it
    input logic hold_i,

    input ptp_tod_t tod_next_i,

    output logic armed_o,
    output logic perout_o,
    output logic fired_o,
    output logic disarmed_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================

  localparam int unsigned PART_W = 16;
  localparam int unsigned PERIOD_NS_W = 32;
  localparam int unsigned PERIOD_SEC_W = 3;
  localparam int unsigned PERIOD_SECONDS_MAX = 4;
  localparam int unsigned NS_SUM_W = NS_W + 2;
  localparam logic [NS_SUM_W-1:0] NS_WRAP = NS_SUM_W'(NS_PER_SEC);
  localparam int unsigned SCALED_W = FRAC_W + PART_W;

  // A target is sec + (ns + rem / den) ns, with rem below den
  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [PART_W-1:0] rem;
  } target_t;

  typedef struct packed {
    logic [PERIOD_SEC_W-1:0] sec;
    logic [NS_W-1:0]         ns;
    logic [PART_W-1:0]       num;
    logic [PART_W-1:0]       den;
  } period_t;

  typedef struct packed {
    logic            roll;
    logic [NS_W-1:0] ns;
  } ns_sum_t;

  function automatic ns_sum_t ns_add(input logic [NS_W-1:0] a, input logic [NS_W-1:0] b,
                                     input logic carry);
    logic    [NS_SUM_W-1:0] plain;
    logic    [NS_SUM_W-1:0] wrap;
    ns_sum_t                result;
    plain       = NS_SUM_W'(a) + NS_SUM_W'(b) + NS_SUM_W'(carry);
    wrap        = plain - NS_WRAP;
    result.roll = !wrap[NS_SUM_W-1];
    result.ns   = result.roll ? wrap[NS_W-1:0] : plain[NS_W-1:0];
    return result;
  endfunction

  // Whole seconds of the period by comparison with their multiples, and a
  // fraction num / den that becomes 0 / 1 unless num is below den
  function automatic period_t split_period(input logic [PERIOD_NS_W-1:0] period_ns,
                                           input logic [PART_W-1:0] num,
                                           input logic [PART_W-1:0] den);
    period_t period;
    period.sec = '0;
    period.ns  = NS_W'(period_ns);
    for (int unsigned seconds = 1; seconds <= PERIOD_SECONDS_MAX; seconds++) begin
      if (period_ns >= PERIOD_NS_W'(64'(seconds) * 64'(NS_PER_SEC))) begin
        period.sec = PERIOD_SEC_W'(seconds);
        period.ns  = NS_W'(period_ns - PERIOD_NS_W'(64'(seconds) * 64'(NS_PER_SEC)));
      end
    end
    if (num < den) begin
      period.num = num;
      period.den = den;
    end else begin
      period.num = '0;
      period.den = PART_W'(1);
    end
    return period;
  endfunction

  // The next target. The remainder takes num and gives back den with a
  // carry into the ns, so the fraction is kept exactly.
  function automatic target_t advance(input target_t target, input period_t period);
    logic    [  PART_W:0] rem_sum;
    logic    [PART_W+1:0] rem_wrap;
    logic                 rem_carry;
    ns_sum_t              ns_sum;
    target_t              result;
    rem_sum    = {1'b0, target.rem} + {1'b0, period.num};
    rem_wrap   = {1'b0, rem_sum} - {2'b00, period.den};
    rem_carry  = !rem_wrap[PART_W+1];
    ns_sum     = ns_add(target.ns, period.ns, rem_carry);
    result.sec = target.sec + SEC_W'(period.sec) + SEC_W'(ns_sum.roll);
    result.ns  = ns_sum.ns;
    result.rem = rem_carry ? rem_wrap[PART_W-1:0] : rem_sum[PART_W-1:0];
    return result;
  endfunction

  // ===========================================================================
  // Target reached
  // ===========================================================================

  // The ToD of the next cycle is compared, so the output rises in the first
  // cycle whose ToD is at or past the target. On equal seconds and ns the
  // fraction is compared exactly as frac * den >= rem * 2^32.
  target_t                target_q;
  target_t                ahead_q;
  period_t                period_q;
  logic                   armed_q;
  logic                   arming_q;
  logic    [SCALED_W-1:0] frac_scaled;
  logic                   sec_above;
  logic                   sec_equal;
  logic                   ns_above;
  logic                   ns_equal;
  logic                   frac_reached;
  logic                   reached;
  logic                   fire;

  assign frac_scaled  = SCALED_W'(tod_next_i.frac) * SCALED_W'(period_q.den);
  assign sec_above    = tod_next_i.sec > target_q.sec;
  assign sec_equal    = tod_next_i.sec == target_q.sec;
  assign ns_above     = tod_next_i.ns > target_q.ns;
  assign ns_equal     = tod_next_i.ns == target_q.ns;
  assign frac_reached = frac_scaled[SCALED_W-1:FRAC_W] >= target_q.rem;
  assign reached      = sec_above || (sec_equal && (ns_above || (ns_equal && frac_reached)));
  assign fire         = armed_q && !hold_i && reached;

  logic unused_scaled;

  assign unused_scaled = ^frac_scaled[FRAC_W-1:0];

  // ===========================================================================
  // Arming and targets
  // ===========================================================================

  // An arm loads the start and the period at once and turns the output on a
  // cycle later, when the second target has been formed. A disarm or a set
  // or step cancels an arm of an earlier cycle and yields to an arm of the
  // same cycle.
  logic                 start_roll;
  target_t              start;
  logic    [PART_W-1:0] width_q;
  logic                 disarmed_q;

  always_comb begin
    start_roll = cfg_i.start_ns >= NS_PER_SEC;
    start.sec  = cfg_i.start_sec + SEC_W'(start_roll);
    start.ns   = start_roll ? cfg_i.start_ns - NS_PER_SEC : cfg_i.start_ns;
    start.rem  = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      arming_q   <= 1'b0;
      target_q   <= '0;
      ahead_q    <= '0;
      period_q   <= '0;
      width_q    <= '0;
      disarmed_q <= 1'b0;
    end else begin
      disarmed_q <= jump_i && !arm_i && (armed_q || arming_q);
      if (arm_i) begin
        armed_q  <= 1'b0;
        arming_q <= 1'b1;
        target_q <= start;
        period_q <= split_period(cfg_i.period_ns, cfg_i.period_num, cfg_i.period_den);
        width_q  <= cfg_i.width;
      end else if (disarm_i || jump_i) begin
        armed_q  <= 1'b0;
        arming_q <= 1'b0;
      end else if (arming_q) begin
        armed_q  <= 1'b1;
        arming_q <= 1'b0;
        ahead_q  <= advance(target_q, period_q);
      end else if (fire) begin
        target_q <= ahead_q;
        ahead_q  <= advance(ahead_q, period_q);
      end
    end
  end

  // ===========================================================================
  // Output pulse
  // ===========================================================================

  logic              pulse_q;
  logic [PART_W-1:0] pulse_left_q;
  logic              fired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_q      <= 1'b0;
      pulse_left_q <= '0;
      fired_q      <= 1'b0;
    end else begin
      fired_q <= fire;
      if (fire) begin
        pulse_q      <= (width_q != '0);
        pulse_left_q <= width_q - PART_W'(1);
      end else if (pulse_q) begin
        if (pulse_left_q == '0) begin
          pulse_q <= 1'b0;
        end else begin
          pulse_left_q <= pulse_left_q - PART_W'(1);
        end
      end
    end
  end

  assign armed_o    = armed_q;
  assign perout_o   = pulse_q;
  assign fired_o    = fired_q;
  assign disarmed_o = disarmed_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(
      a_remainder_below_den,
      armed_q && (period_q.den != '0) |-> (target_q.rem < period_q.den) && (ahead_q.rem < period_q.den))
  `SPS_ASSERT(a_target_ns_below_second,
              armed_q |-> (target_q.ns < NS_PER_SEC) && (ahead_q.ns < NS_PER_SEC))
  `SPS_ASSERT(a_period_ns_below_second, arming_q || armed_q |-> period_q.ns < NS_PER_SEC)
  `SPS_ASSERT(a_no_fire_unarmed, fired_q |-> $past(armed_q))
  `SPS_ASSERT(a_not_both_states, !(armed_q && arming_q))

  `SPS_COVER(c_fire_on_fraction, fire && sec_equal && ns_equal && (target_q.rem != '0))
  `SPS_COVER(c_fire_while_high, fire && pulse_q)

endmodule
