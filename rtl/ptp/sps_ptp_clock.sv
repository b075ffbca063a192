// =============================================================================
// sps_ptp_clock.sv : time of day, system time and clock outputs
// =============================================================================

module sps_ptp_clock
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ptp_clock_cfg_t cfg_i,

    // Software commands
    input logic           sw_cmd_valid_i,
    input ptp_clock_cmd_t sw_cmd_i,

    // Servo results
    input logic      servo_step_valid_i,
    input ptp_step_t servo_step_i,
    input logic      servo_freq_valid_i,
    input ptp_freq_t servo_freq_i,

    // Periodic output
    input  ptp_perout_cfg_t perout_cfg_i,
    input  logic            perout_arm_i,
    input  logic            perout_disarm_i,
    output logic            perout_armed_o,

    // External events, synchronized
    input  ptp_ext_cfg_t                  ext_cfg_i,
    input  logic         [EXT_INPUTS-1:0] ext_event_i,
    output logic         [EXT_INPUTS-1:0] ext_record_valid_o,
    output ptp_record_t  [EXT_INPUTS-1:0] ext_record_o,

    // Time of this cycle and of the next
    output ptp_time_t              time_o,
    output ptp_time_t              time_next_o,
    output logic      [ SYS_W-1:0] sys_time_o,
    output logic      [FREQ_W-1:0] freq_o,

    // Snapshot for reads
    output logic                 snapshot_valid_o,
    output ptp_tod_t             snapshot_tod_o,
    output logic     [SYS_W-1:0] snapshot_sys_o,

    output logic              pps_o,
    output logic              perout_o,
    output logic              step_o,
    output ptp_clock_events_t events_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // The sum of the nominal increment and the clamped frequency word keeps a
  // sign bit and one bit of overflow
  localparam int unsigned INC_SUM_W = INC_W + 2;

  // ===========================================================================
  // Command acceptance
  // ===========================================================================

  // A servo result carries the epoch of its sample and is compared with the
  // epoch that counts every set and step already accepted, including those
  // still on their way to the ToD. So a result that was computed before a
  // software write never lands after it.
  logic [EPOCH_W-1:0] epoch_accepted_q;

  logic               sw_jump;
  logic               sw_freq;
  logic               sw_snapshot;
  logic               step_current;
  logic               freq_current;
  logic               servo_step_take;
  logic               servo_step_stale;
  logic               servo_step_overridden;
  logic               servo_freq_take;
  logic               servo_freq_stale;
  logic               jump;

  assign sw_jump = sw_cmd_valid_i
                && ((sw_cmd_i.cmd == CLOCK_CMD_SET) || (sw_cmd_i.cmd == CLOCK_CMD_STEP));
  assign sw_freq = sw_cmd_valid_i && (sw_cmd_i.cmd == CLOCK_CMD_FREQ);
  assign sw_snapshot = sw_cmd_valid_i && (sw_cmd_i.cmd == CLOCK_CMD_SNAPSHOT);

  assign step_current = cfg_i.servo_enable && (servo_step_i.epoch == epoch_accepted_q);
  assign freq_current = cfg_i.servo_enable && (servo_freq_i.epoch == epoch_accepted_q);

  // Software wins a cycle shared with a servo result of the same kind
  assign servo_step_take = servo_step_valid_i && step_current && !sw_jump;
  assign servo_step_overridden = servo_step_valid_i && step_current && sw_jump;
  assign servo_step_stale = servo_step_valid_i && !step_current;
  assign servo_freq_take = servo_freq_valid_i && freq_current && !sw_freq;
  assign servo_freq_stale = servo_freq_valid_i && !servo_freq_take;

  assign jump = sw_jump || servo_step_take;

  // ===========================================================================
  // Accepted commands
  // ===========================================================================

  logic                            jump_valid_q;
  logic                            jump_set_q;
  ptp_tod_t                        jump_value_q;
  logic              [EPOCH_W-1:0] jump_epoch_q;
  logic              [ FREQ_W-1:0] freq_q;
  logic                            snapshot_req_q;
  ptp_clock_events_t               events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_accepted_q <= '0;
      jump_valid_q     <= 1'b0;
      jump_set_q       <= 1'b0;
      jump_value_q     <= '0;
      jump_epoch_q     <= '0;
      freq_q           <= '0;
      snapshot_req_q   <= 1'b0;
      events_q         <= '0;
    end else begin
      jump_valid_q   <= jump;
      jump_set_q     <= sw_jump && (sw_cmd_i.cmd == CLOCK_CMD_SET);
      snapshot_req_q <= sw_snapshot;

      if (jump) begin
        epoch_accepted_q <= epoch_accepted_q + EPOCH_W'(1);
        jump_epoch_q     <= epoch_accepted_q + EPOCH_W'(1);
        if (sw_jump) begin
          jump_value_q <= sw_cmd_i.value;
        end else begin
          jump_value_q <= '{sec: servo_step_i.sec, ns: servo_step_i.ns, frac: servo_step_i.frac};
        end
      end

      if (sw_freq) begin
        freq_q <= sw_cmd_i.freq;
      end else if (servo_freq_take) begin
        freq_q <= servo_freq_i.word;
      end

      events_q.servo_step_applied    <= servo_step_take;
      events_q.servo_result_stale    <= servo_step_stale || servo_freq_stale;
      events_q.servo_step_overridden <= servo_step_overridden;
      events_q.perout_fired          <= 1'b0;
      events_q.perout_disarmed       <= 1'b0;
    end
  end

  // ===========================================================================
  // Effective increment
  // ===========================================================================

  // Nominal increment plus the frequency word clamped to the limit. The sum
  // saturates to the 8.32 range, which only a nominal increment within 2^24
  // of either end can reach.
  logic        [FREQ_MAX_W-1:0] freq_limit;
  logic signed [    FREQ_W-1:0] freq_high;
  logic signed [    FREQ_W-1:0] freq_clamped;
  logic signed [ INC_SUM_W-1:0] inc_sum;
  logic        [     INC_W-1:0] inc_d;
  logic        [     INC_W-1:0] inc_q;

  always_comb begin
    freq_limit = (cfg_i.freq_max > FREQ_MAX_LIMIT) ? FREQ_MAX_LIMIT : cfg_i.freq_max;
    freq_high  = $signed(FREQ_W'(freq_limit));
    if ($signed(freq_q) > freq_high) begin
      freq_clamped = freq_high;
    end else if ($signed(freq_q) < -freq_high) begin
      freq_clamped = -freq_high;
    end else begin
      freq_clamped = $signed(freq_q);
    end
    inc_sum = $signed({2'b00, cfg_i.nominal_inc}) + INC_SUM_W'(freq_clamped);
    if (inc_sum[INC_SUM_W-1]) begin
      inc_d = '0;
    end else if (inc_sum[INC_SUM_W-2]) begin
      inc_d = '1;
    end else begin
      inc_d = inc_sum[INC_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= NOMINAL_INC_RESET;
    end else begin
      inc_q <= inc_d;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic second_next;
  logic jump_pending;

  sps_ptp_clock_tod u_tod (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .inc_i         (inc_q),
      .jump_valid_i  (jump_valid_q),
      .jump_set_i    (jump_set_q),
      .jump_value_i  (jump_value_q),
      .jump_epoch_i  (jump_epoch_q),
      .time_o        (time_o),
      .time_next_o   (time_next_o),
      .sys_time_o    (sys_time_o),
      .second_next_o (second_next),
      .jump_pending_o(jump_pending),
      .step_o        (step_o)
  );

  // ===========================================================================
  // Snapshot
  // ===========================================================================

  logic                 snapshot_valid_q;
  ptp_tod_t             snapshot_tod_q;
  logic     [SYS_W-1:0] snapshot_sys_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_valid_q <= 1'b0;
      snapshot_tod_q   <= '0;
      snapshot_sys_q   <= '0;
    end else begin
      snapshot_valid_q <= snapshot_req_q;
      if (snapshot_req_q) begin
        snapshot_tod_q <= time_o.tod;
        snapshot_sys_q <= sys_time_o;
      end
    end
  end

  // ===========================================================================
  // PPS
  // ===========================================================================

  logic        pps_q;
  logic [15:0] pps_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_q      <= 1'b0;
      pps_left_q <= '0;
    end else begin
      if (second_next) begin
        pps_q      <= (cfg_i.pps_width != '0);
        pps_left_q <= cfg_i.pps_width - 16'd1;
      end else if (pps_q) begin
        if (pps_left_q == '0) begin
          pps_q <= 1'b0;
        end else begin
          pps_left_q <= pps_left_q - 16'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Periodic output and external events
  // ===========================================================================

  logic perout_fired;
  logic perout_disarmed;

  sps_ptp_perout u_perout (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (perout_cfg_i),
      .arm_i     (perout_arm_i),
      .disarm_i  (perout_disarm_i),
      .jump_i    (jump),
      .hold_i    (jump_valid_q || jump_pending),
      .tod_next_i(time_next_o.tod),
      .armed_o   (perout_armed_o),
      .perout_o  (perout_o),
      .fired_o   (perout_fired),
      .disarmed_o(perout_disarmed)
  );

  sps_ptp_events u_events (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (ext_cfg_i),
      .event_i       (ext_event_i),
      .tod_i         (time_o.tod),
      .record_valid_o(ext_record_valid_o),
      .record_o      (ext_record_o)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign freq_o           = freq_q;
  assign snapshot_valid_o = snapshot_valid_q;
  assign snapshot_tod_o   = snapshot_tod_q;
  assign snapshot_sys_o   = snapshot_sys_q;
  assign pps_o            = pps_q;

  always_comb begin
    events_o                 = events_q;
    events_o.perout_fired    = perout_fired;
    events_o.perout_disarmed = perout_disarmed;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_servo_step_current,
              servo_step_take |-> cfg_i.servo_enable && (servo_step_i.epoch == epoch_accepted_q))
  `SPS_ASSERT(a_servo_freq_current,
              servo_freq_take |-> cfg_i.servo_enable && (servo_freq_i.epoch == epoch_accepted_q))
  `SPS_ASSERT(a_one_jump_per_cycle, !(sw_jump && servo_step_take))
  `SPS_ASSERT(a_epoch_accepted_leads, (epoch_accepted_q - time_next_o.epoch) <= EPOCH_W'(2))

  `SPS_ASSERT_KNOWN(a_outputs_known, {pps_o, perout_o, step_o, events_o, ext_record_valid_o,
                                      snapshot_valid_o, perout_armed_o})

  `SPS_COVER(c_step_overridden, servo_step_overridden)
  `SPS_COVER(c_freq_overridden, servo_freq_valid_i && freq_current && sw_freq)

endmodule
