// =============================================================================
// sps_ptp_clock_tod.sv : time of day and system time counters
// =============================================================================

module sps_ptp_clock_tod
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Effective increment of the cycle after next
    input logic [INC_W-1:0] inc_i,

    // Set or step, accepted in the previous cycle
    input logic                   jump_valid_i,
    input logic                   jump_set_i,
    input ptp_tod_t               jump_value_i,
    input logic     [EPOCH_W-1:0] jump_epoch_i,

    // Time of this cycle and of the next
    output ptp_time_t             time_o,
    output ptp_time_t             time_next_o,
    output logic      [SYS_W-1:0] sys_time_o,

    // The increment of this cycle carries the next ToD into a new second
    output logic second_next_o,

    // A set or step waits in the addend stage
    output logic jump_pending_o,

    output logic step_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================

  // The ns sums below stay under 2^31, so bit 31 of a wrapped sum is its sign
  localparam int unsigned NS_SUM_W = NS_W + 2;
  localparam logic [NS_SUM_W-1:0] NS_WRAP = NS_SUM_W'(NS_PER_SEC);

  localparam ptp_tod_t INC_RESET_TOD = '{
      sec: '0,
      ns: NS_W'(NOMINAL_INC_RESET[INC_W-1:FRAC_W]),
      frac: NOMINAL_INC_RESET[FRAC_W-1:0]
  };

  typedef struct packed {
    logic            roll;
    logic [NS_W-1:0] ns;
  } ns_sum_t;

  // a + b + carry, less 10^9 when the sum reaches it. The sums with and
  // without the wrap and for either carry are formed side by side, so the
  // carry and the wrap decision only select.
  function automatic ns_sum_t ns_add(input logic [NS_W-1:0] a, input logic [NS_W-1:0] b,
                                     input logic carry);
    logic    [    NS_W-1:0] plain_0;
    logic    [    NS_W-1:0] plain_1;
    logic    [NS_SUM_W-1:0] wrap_0;
    logic    [NS_SUM_W-1:0] wrap_1;
    logic    [    NS_W-1:0] plain;
    logic    [NS_SUM_W-1:0] wrap;
    ns_sum_t                result;
    plain_0     = a + b;
    plain_1     = a + b + NS_W'(1);
    wrap_0      = NS_SUM_W'(a) + NS_SUM_W'(b) - NS_WRAP;
    wrap_1      = NS_SUM_W'(a) + NS_SUM_W'(b) + NS_SUM_W'(1) - NS_WRAP;
    plain       = carry ? plain_1 : plain_0;
    wrap        = carry ? wrap_1 : wrap_0;
    result.roll = !wrap[NS_SUM_W-1];
    result.ns   = result.roll ? wrap[NS_W-1:0] : plain;
    return result;
  endfunction

  // ===========================================================================
  // Addend stage
  // ===========================================================================

  // The addend of a cycle is its increment plus a step, or the set value
  // alone, normalized to ns below 10^9. A value whose ns field is 10^9 or
  // more (up to 2^30 - 1) is taken as that many ns and carries one second.
  ptp_tod_t               jump_value;
  logic     [  INC_W-1:0] inc_part;
  logic     [   FRAC_W:0] add_frac;
  ns_sum_t                add_ns;
  ptp_tod_t               add_d;

  // The step alone, normalized, and whether the increment carries it into
  // the next second. Together they decide the PPS edge of a stepped cycle.
  logic                   step_wrap;
  logic     [   NS_W-1:0] step_ns;

  ptp_tod_t               add_q;
  logic     [   NS_W-1:0] add_step_ns_q;
  logic     [ FRAC_W-1:0] add_step_frac_q;
  logic                   add_inc_roll_q;
  logic                   add_jump_q;
  logic                   add_set_q;
  logic     [EPOCH_W-1:0] add_epoch_q;
  logic     [  INC_W-1:0] inc_next_q;

  always_comb begin
    jump_value = jump_valid_i ? jump_value_i : '0;
    inc_part   = (jump_valid_i && jump_set_i) ? '0 : inc_i;
    add_frac   = {1'b0, jump_value.frac} + {1'b0, inc_part[FRAC_W-1:0]};
    add_ns     = ns_add(jump_value.ns, NS_W'(inc_part[INC_W-1:FRAC_W]), add_frac[FRAC_W]);
    add_d.sec  = jump_value.sec + SEC_W'(add_ns.roll);
    add_d.ns   = add_ns.ns;
    add_d.frac = add_frac[FRAC_W-1:0];
    step_wrap  = jump_value.ns >= NS_W'(NS_PER_SEC);
    step_ns    = step_wrap ? jump_value.ns - NS_W'(NS_PER_SEC) : jump_value.ns;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_q           <= INC_RESET_TOD;
      add_step_ns_q   <= '0;
      add_step_frac_q <= '0;
      add_inc_roll_q  <= 1'b0;
      add_jump_q      <= 1'b0;
      add_set_q       <= 1'b0;
      add_epoch_q     <= '0;
      inc_next_q      <= NOMINAL_INC_RESET;
    end else begin
      add_q           <= add_d;
      add_step_ns_q   <= step_ns;
      add_step_frac_q <= jump_value.frac;
      add_inc_roll_q  <= add_ns.roll && !step_wrap;
      add_jump_q      <= jump_valid_i;
      add_set_q       <= jump_valid_i && jump_set_i;
      add_epoch_q     <= jump_epoch_i;
      inc_next_q      <= inc_i;
    end
  end

  // ===========================================================================
  // ToD of the next cycle
  // ===========================================================================

  ptp_tod_t                next_q;
  logic     [ EPOCH_W-1:0] epoch_next_q;
  logic                    second_next_q;
  logic                    jump_next_q;
  logic     [    FRAC_W:0] count_frac;
  ns_sum_t                 count_ns;
  logic     [   SEC_W-1:0] count_sec_0;
  logic     [   SEC_W-1:0] count_sec_1;
  logic     [    FRAC_W:0] stepped_frac;
  logic     [NS_SUM_W-1:0] stepped_sum;
  logic                    stepped_roll;
  logic                    opens_second;
  ptp_tod_t                next_d;

  always_comb begin
    count_frac = {1'b0, next_q.frac} + {1'b0, add_q.frac};
    count_ns = ns_add(next_q.ns, add_q.ns, count_frac[FRAC_W]);
    count_sec_0 = next_q.sec + add_q.sec;
    count_sec_1 = next_q.sec + add_q.sec + SEC_W'(1);

    // The increment opens a second when the ToD carries once more than the
    // ToD plus the step alone
    stepped_frac = {1'b0, next_q.frac} + {1'b0, add_step_frac_q};
    stepped_sum = NS_SUM_W'(next_q.ns) + NS_SUM_W'(add_step_ns_q) + NS_SUM_W'(stepped_frac[FRAC_W]);
    stepped_roll = stepped_sum >= NS_WRAP;
    if (add_inc_roll_q) begin
      opens_second = count_ns.roll || !stepped_roll;
    end else begin
      opens_second = count_ns.roll && !stepped_roll;
    end
    if (add_set_q) begin
      next_d = add_q;
    end else begin
      next_d.sec  = count_ns.roll ? count_sec_1 : count_sec_0;
      next_d.ns   = count_ns.ns;
      next_d.frac = count_frac[FRAC_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q        <= INC_RESET_TOD;
      epoch_next_q  <= '0;
      second_next_q <= 1'b0;
      jump_next_q   <= 1'b0;
    end else begin
      next_q        <= next_d;
      second_next_q <= opens_second && !add_set_q;
      jump_next_q   <= add_jump_q;
      if (add_jump_q) begin
        epoch_next_q <= add_epoch_q;
      end
    end
  end

  // ===========================================================================
  // ToD and system time of this cycle
  // ===========================================================================

  ptp_tod_t               tod_q;
  logic     [EPOCH_W-1:0] epoch_q;
  logic                   step_q;
  logic     [  SYS_W-1:0] sys_q;
  logic     [  INC_W-1:0] inc_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_q     <= '0;
      epoch_q   <= '0;
      step_q    <= 1'b0;
      sys_q     <= '0;
      inc_now_q <= NOMINAL_INC_RESET;
    end else begin
      tod_q     <= next_q;
      epoch_q   <= epoch_next_q;
      step_q    <= jump_next_q;
      sys_q     <= sys_q + SYS_W'(inc_now_q);
      inc_now_q <= inc_next_q;
    end
  end

  assign time_o         = '{tod: tod_q, epoch: epoch_q};
  assign time_next_o    = '{tod: next_q, epoch: epoch_next_q};
  assign sys_time_o     = sys_q;
  assign second_next_o  = second_next_q;
  assign jump_pending_o = add_jump_q;
  assign step_o         = step_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_tod_ns_below_second, tod_q.ns < NS_PER_SEC)
  `SPS_ASSERT(a_next_ns_below_second, next_q.ns < NS_PER_SEC)
  `SPS_ASSERT(a_add_ns_below_second, add_q.ns < NS_PER_SEC)

  `SPS_ASSERT(a_sys_advance, $past(rst_ni) |-> sys_q == $past(sys_q) + SYS_W'($past(inc_now_q)))

  `SPS_ASSERT(a_increment_applied, $past(rst_ni) && $past(rst_ni, 2) |-> inc_now_q == $past
                                   (inc_i, 2))
  `SPS_ASSERT(a_tod_follows_next, $past(rst_ni) |-> (tod_q == $past(next_q)) && (epoch_q == $past
                                  (epoch_next_q)))
  `SPS_ASSERT(a_epoch_moves_on_jump, (epoch_q != $past(epoch_q)) |-> step_q)

  `SPS_ASSERT_KNOWN(a_time_known, {time_o, time_next_o, sys_time_o})

  `SPS_COVER(c_second_by_increment, second_next_q)
  `SPS_COVER(c_jump_across_second, add_jump_q && !add_set_q && count_ns.roll)

endmodule
