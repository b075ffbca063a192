// =============================================================================
// sps_ptp_clock_props.sv : formal harness of the PTP clock
// =============================================================================

module sps_ptp_clock_props
  import sps_ptp_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input ptp_clock_cfg_t                   cfg_i,
    input logic                             sw_cmd_valid_i,
    input ptp_clock_cmd_t                   sw_cmd_i,
    input logic                             servo_step_valid_i,
    input ptp_step_t                        servo_step_i,
    input logic                             servo_freq_valid_i,
    input ptp_freq_t                        servo_freq_i,
    input ptp_perout_cfg_t                  perout_cfg_i,
    input logic                             perout_arm_i,
    input logic                             perout_disarm_i,
    input ptp_ext_cfg_t                     ext_cfg_i,
    input logic            [EXT_INPUTS-1:0] ext_event_i
);

  // ===========================================================================
  // Clock under test
  // ===========================================================================

  logic                               perout_armed;
  logic              [EXT_INPUTS-1:0] ext_record_valid;
  ptp_record_t       [EXT_INPUTS-1:0] ext_record;
  ptp_time_t                          time_now;
  ptp_time_t                          time_next;
  logic              [     SYS_W-1:0] sys_time;
  logic              [    FREQ_W-1:0] freq;
  logic                               snapshot_valid;
  ptp_tod_t                           snapshot_tod;
  logic              [     SYS_W-1:0] snapshot_sys;
  logic                               pps;
  logic                               perout;
  logic                               step;
  ptp_clock_events_t                  events;

  sps_ptp_clock u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .sw_cmd_valid_i    (sw_cmd_valid_i),
      .sw_cmd_i          (sw_cmd_i),
      .servo_step_valid_i(servo_step_valid_i),
      .servo_step_i      (servo_step_i),
      .servo_freq_valid_i(servo_freq_valid_i),
      .servo_freq_i      (servo_freq_i),
      .perout_cfg_i      (perout_cfg_i),
      .perout_arm_i      (perout_arm_i),
      .perout_disarm_i   (perout_disarm_i),
      .perout_armed_o    (perout_armed),
      .ext_cfg_i         (ext_cfg_i),
      .ext_event_i       (ext_event_i),
      .ext_record_valid_o(ext_record_valid),
      .ext_record_o      (ext_record),
      .time_o            (time_now),
      .time_next_o       (time_next),
      .sys_time_o        (sys_time),
      .freq_o            (freq),
      .snapshot_valid_o  (snapshot_valid),
      .snapshot_tod_o    (snapshot_tod),
      .snapshot_sys_o    (snapshot_sys),
      .pps_o             (pps),
      .perout_o          (perout),
      .step_o            (step),
      .events_o          (events)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // ===========================================================================
  // Reference increment
  // ===========================================================================

  localparam int unsigned SUM_W = INC_W + 2;
  localparam int unsigned SUB_W = NS_W + FRAC_W + 1;
  localparam logic [SUB_W-1:0] SUB_SECOND = SUB_W'(NS_PER_SEC) << FRAC_W;

  // Nominal increment plus the frequency word clamped to min(limit, 2^24),
  // held in the 8.32 range
  function automatic logic [INC_W-1:0] effective_increment(input ptp_clock_cfg_t cfg,
                                                           input logic [FREQ_W-1:0] word);
    logic signed [SUM_W-1:0] limit;
    logic signed [SUM_W-1:0] value;
    logic signed [SUM_W-1:0] sum;
    limit = (cfg.freq_max > FREQ_MAX_LIMIT) ? SUM_W'(FREQ_MAX_LIMIT) : SUM_W'(cfg.freq_max);
    value = SUM_W'($signed(word));
    if (value > limit) value = limit;
    if (value < -limit) value = -limit;
    sum = SUM_W'(cfg.nominal_inc) + value;
    if (sum < 0) sum = '0;
    if (sum > SUM_W'({INC_W{1'b1}})) sum = SUM_W'({INC_W{1'b1}});
    return INC_W'(sum);
  endfunction

  // The increment of a cycle comes from the configuration and the frequency
  // word of three cycles before, and the first three cycles after reset use
  // the reset value
  logic [      2:0][INC_W-1:0] inc_pipe_q;
  logic                        past_valid_q;
  logic [SYS_W-1:0]            sys_prev_q;
  logic [SUB_W-1:0]            sub_sum;
  logic                        sub_roll;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_pipe_q   <= {3{NOMINAL_INC_RESET}};
      past_valid_q <= 1'b0;
      sys_prev_q   <= '0;
    end else begin
      inc_pipe_q   <= {inc_pipe_q[1:0], effective_increment(cfg_i, freq)};
      past_valid_q <= 1'b1;
      sys_prev_q   <= sys_time + SYS_W'(inc_pipe_q[2]);
    end
  end

  // The ToD one increment later, in ns and fraction below the second
  assign sub_sum  = {time_now.tod.ns, time_now.tod.frac} + SUB_W'(inc_pipe_q[2]);
  assign sub_roll = sub_sum >= SUB_SECOND;

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // The ns field of the ToD stays below 10^9 through every step and write,
  // whatever value a command carries
  a_clock_ns_below_second : assert property (@(posedge clk_i)
    !rst_ni || (time_now.tod.ns < NS_PER_SEC));
  a_clock_next_ns_below_second : assert property (@(posedge clk_i)
    !rst_ni || (time_next.tod.ns < NS_PER_SEC));

  // The system time advances by the effective increment modulo 2^80
  a_clock_sys_advance : assert property (@(posedge clk_i)
    !rst_ni || !past_valid_q || (sys_time == sys_prev_q));

  // The ToD of the next cycle is the ToD of this cycle and its increment,
  // unless a set or step lands
  a_clock_tod_advance : assert property (@(posedge clk_i)
    !rst_ni || u_dut.u_tod.jump_next_q
    || ({time_next.tod.ns, time_next.tod.frac} == SUB_W'(sub_roll ? sub_sum - SUB_SECOND : sub_sum)
        && time_next.tod.sec == time_now.tod.sec + SEC_W'(sub_roll)));

  // Invariants that make the properties inductive
  a_clock_inc_pipeline : assert property (@(posedge clk_i)
    !rst_ni || ({u_dut.u_tod.inc_now_q, u_dut.u_tod.inc_next_q, u_dut.inc_q} == inc_pipe_q));
  a_clock_add_ns_below_second : assert property (@(posedge clk_i)
    !rst_ni || (u_dut.u_tod.add_q.ns < NS_PER_SEC));
  a_clock_add_is_increment : assert property (@(posedge clk_i)
    !rst_ni || u_dut.u_tod.add_jump_q
    || (u_dut.u_tod.add_q == {SEC_W'(0), NS_W'(u_dut.u_tod.inc_next_q[INC_W-1:FRAC_W]),
                              u_dut.u_tod.inc_next_q[FRAC_W-1:0]}));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_clock_step_at_rollover : cover property (@(posedge clk_i)
    rst_ni && step && (time_now.tod.ns == NS_W'(NS_PER_SEC - 1)));
  c_clock_pps : cover property (@(posedge clk_i)
    rst_ni && pps);
  c_clock_sys_wrap : cover property (@(posedge clk_i)
    rst_ni && past_valid_q && (sys_time < SYS_W'(u_dut.u_tod.inc_now_q)) && (sys_time != '0));

  // verilog_format: on

endmodule
