// =============================================================================
// sps_ptp_clock_sva.sv : PTP clock properties for simulation
// =============================================================================

module sps_ptp_clock_sva
  import sps_ptp_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input ptp_clock_cfg_t              cfg_i,
    input logic                        sw_cmd_valid_i,
    input ptp_clock_cmd_t              sw_cmd_i,
    input logic                        servo_freq_valid_i,
    input ptp_time_t                   time_o,
    input ptp_time_t                   time_next_o,
    input logic           [ SYS_W-1:0] sys_time_o,
    input logic           [FREQ_W-1:0] freq_o,
    input logic                        pps_o,
    input logic                        step_o
);

  // ===========================================================================
  // Reference increment
  // ===========================================================================

  localparam longint unsigned SUB_SECOND = 64'(NS_PER_SEC) << FRAC_W;

  // Nominal increment plus the frequency word clamped to min(limit, 2^24),
  // held in the 8.32 range
  function automatic logic [INC_W-1:0] effective_increment(input logic [INC_W-1:0] nominal,
                                                           input logic [FREQ_MAX_W-1:0] freq_max,
                                                           input logic [FREQ_W-1:0] word);
    longint limit;
    longint freq;
    longint sum;
    limit = (freq_max > FREQ_MAX_LIMIT) ? longint'(FREQ_MAX_LIMIT) : longint'(freq_max);
    freq  = longint'($signed(word));
    if (freq > limit) freq = limit;
    if (freq < -limit) freq = -limit;
    sum = longint'(nominal) + freq;
    if (sum < 0) sum = 0;
    if (sum > (longint'(1) << INC_W) - 1) sum = (longint'(1) << INC_W) - 1;
    return INC_W'(sum);
  endfunction

  // The ToD one increment later
  function automatic ptp_tod_t tod_advance(input ptp_tod_t tod, input logic [INC_W-1:0] inc);
    longint unsigned sub;
    ptp_tod_t        result;
    sub = (longint'(tod.ns) << FRAC_W) + longint'(tod.frac) + longint'(inc);
    result.sec = tod.sec;
    if (sub >= SUB_SECOND) begin
      sub        = sub - SUB_SECOND;
      result.sec = tod.sec + SEC_W'(1);
    end
    result.ns   = NS_W'(sub >> FRAC_W);
    result.frac = FRAC_W'(sub);
    return result;
  endfunction

  // The increment of a cycle comes from the configuration and the frequency
  // word of three cycles before, and the first three cycles after reset use
  // the reset value
  logic [2:0][INC_W-1:0] inc_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_pipe_q <= {3{NOMINAL_INC_RESET}};
    end else begin
      inc_pipe_q <= {
        inc_pipe_q[1:0], effective_increment(cfg_i.nominal_inc, cfg_i.freq_max, freq_o)
      };
    end
  end

  // A SET accepted in cycle k shows as step_o in k + 4
  logic [      3:0] set_pipe_q;
  logic [INC_W-1:0] inc_last_q;
  logic             set_applied;
  logic             carried;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_pipe_q <= '0;
      inc_last_q <= NOMINAL_INC_RESET;
    end else begin
      set_pipe_q <= {set_pipe_q[2:0], sw_cmd_valid_i && (sw_cmd_i.cmd == CLOCK_CMD_SET)};
      inc_last_q <= inc_pipe_q[2];
    end
  end

  // The increment of the last cycle carried into the seconds, after any step
  assign set_applied = set_pipe_q[3];
  assign carried = {time_o.tod.ns, time_o.tod.frac} < (NS_W + FRAC_W)'(inc_last_q);

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  a_clock_ns_below_second : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (time_o.tod.ns < NS_PER_SEC) && (time_next_o.tod.ns < NS_PER_SEC));

  a_clock_sys_advance : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) |-> sys_time_o == $past(sys_time_o) + SYS_W'($past(inc_pipe_q[2])));

  a_clock_tod_advance : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) && !step_o |-> time_o.tod == tod_advance($past(time_o.tod), $past(inc_pipe_q[2])));

  a_clock_next_cycle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) |-> time_o == $past(time_next_o));

  a_clock_step_epoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) |-> step_o == (time_o.epoch != $past(time_o.epoch)));

  a_clock_pps_by_increment : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) && $rose(pps_o) |-> !set_applied && carried);

  a_clock_pps_every_second : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) && !set_applied && carried && ($past(cfg_i.pps_width) != '0)
    |-> pps_o);

  a_clock_freq_source : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) && (freq_o != $past(freq_o)) |->
    $past(sw_cmd_valid_i && (sw_cmd_i.cmd == CLOCK_CMD_FREQ) || servo_freq_valid_i && cfg_i.servo_enable));

  // verilog_format: on

endmodule

bind sps_ptp_clock sps_ptp_clock_sva u_clock_sva (.*);
