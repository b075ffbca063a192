// =============================================================================
// sps_ptp_servo_props.sv : formal harness of the servo result epochs
// =============================================================================

module sps_ptp_servo_props
  import sps_ptp_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input ptp_servo_cfg_t                 cfg_i,
    input logic                           clear_i,
    input logic           [SYS_OUT_W-1:0] sys_time_i,
    input logic           [   FREQ_W-1:0] freq_i,
    input logic                           sample_valid_i,
    input ptp_sample_t                    sample_i,
    input logic                           command_i
);

  // ===========================================================================
  // Servo under test
  // ===========================================================================

  logic              [EPOCH_W-1:0] epoch_q;
  logic                            step_valid;
  ptp_step_t                       step;
  logic                            freq_valid;
  ptp_freq_t                       freq;
  ptp_servo_state_e                state;
  logic                            filter_loaded;
  logic              [   CF_W-1:0] offset;
  logic              [   CF_W-1:0] delay;
  logic              [ FREQ_W-1:0] integral;
  logic              [ FREQ_W-1:0] freq_word;
  ptp_servo_events_t               events;

  sps_ptp_servo u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .clear_i        (clear_i),
      .epoch_i        (epoch_q),
      .sys_time_i     (sys_time_i),
      .freq_i         (freq_i),
      .sample_valid_i (sample_valid_i),
      .sample_i       (sample_i),
      .step_valid_o   (step_valid),
      .step_o         (step),
      .freq_valid_o   (freq_valid),
      .freq_o         (freq),
      .state_o        (state),
      .filter_loaded_o(filter_loaded),
      .offset_o       (offset),
      .delay_o        (delay),
      .integral_o     (integral),
      .freq_word_o    (freq_word),
      .events_o       (events)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  localparam logic signed [CF_W-1:0] NEAR_LIMIT = CF_W'(1) <<< 47;

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Near samples lie within +-2^31 ns, as the matcher sends them
  always_comb begin
    assume (rst_ni == !first_q);
    assume (!sample_valid_i || sample_i.far || (($signed(
        sample_i.value
    ) < NEAR_LIMIT) && ($signed(
        sample_i.value
    ) >= -NEAR_LIMIT)));
  end

  // ===========================================================================
  // Clock: epoch and acceptance of servo results
  // ===========================================================================

  // Every software SET or STEP (command_i) and every applied servo step moves
  // the epoch by one; a result applies only with the current epoch while the
  // servo is enabled, and a command wins over a servo step of its cycle
  logic step_applied;
  logic freq_applied;

  assign step_applied = step_valid && (step.epoch == epoch_q) && cfg_i.enable && !command_i;
  assign freq_applied = freq_valid && (freq.epoch == epoch_q) && cfg_i.enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (command_i || step_applied) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  // ===========================================================================
  // Changes of epoch since the last take
  // ===========================================================================

  localparam int unsigned AGE_W = 5;
  localparam int unsigned LAST_STAGE = 11;

  logic               take;
  logic [EPOCH_W-1:0] previous_epoch_q;
  logic [EPOCH_W-1:0] take_epoch_q;
  logic [  AGE_W-1:0] age_q;
  logic [  AGE_W-1:0] changes_q;
  logic               changed;
  logic [  AGE_W-1:0] changes;

  assign take    = u_dut.take;
  assign changed = epoch_q != previous_epoch_q;
  assign changes = changes_q + AGE_W'(changed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_epoch_q <= '0;
      take_epoch_q     <= '0;
      age_q            <= '1;
      changes_q        <= '0;
    end else begin
      previous_epoch_q <= epoch_q;
      if (take) begin
        take_epoch_q <= epoch_q;
        age_q        <= '0;
        changes_q    <= '0;
      end else begin
        if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
        if (changes_q != '1) begin
          changes_q <= changes;
        end
      end
    end
  end

  // Results of a sample whose processing saw ENABLE clear are withheld
  logic kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= 1'b0;
    end else begin
      kept_q <= u_dut.results_kept;
    end
  end

  logic holdover_update;
  logic moved;

  assign holdover_update = u_dut.freq_holdover_q;
  assign moved           = changes != '0;

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // No servo result is applied after an epoch change since its take
  a_servo_no_step_after_change : assert property (@(posedge clk_i)
    !rst_ni || !step_applied || !moved);
  a_servo_no_freq_after_change : assert property (@(posedge clk_i)
    !rst_ni || !freq_applied || holdover_update || !moved);

  // A step is counted exactly when it is sent
  a_servo_step_event : assert property (@(posedge clk_i)
    !rst_ni || (events.step == step_valid));

  // Invariants that close the induction: one sample in processing, results
  // at fixed stages with the epoch of the take, and at most one change per
  // cycle since it
  a_servo_one_stage : assert property (@(posedge clk_i)
    !rst_ni || ((u_dut.stage_q & (u_dut.stage_q - 1'b1)) == '0));
  a_servo_stage_age : assert property (@(posedge clk_i)
    !rst_ni || ((32'(age_q) >= LAST_STAGE) ? (u_dut.stage_q == '0)
                                          : (u_dut.stage_q == (LAST_STAGE)'(1) << age_q)));
  a_servo_sample_epoch : assert property (@(posedge clk_i)
    !rst_ni || (u_dut.stage_q == '0) || (u_dut.sample_epoch_q == take_epoch_q));
  a_servo_step_stage : assert property (@(posedge clk_i)
    !rst_ni || !step_valid || (u_dut.stage_q[5] && (step.epoch == take_epoch_q)));
  a_servo_freq_stage : assert property (@(posedge clk_i)
    !rst_ni || !freq_valid || holdover_update
    || (u_dut.stage_q[LAST_STAGE] && (freq.epoch == take_epoch_q)));
  a_servo_pi_pipeline : assert property (@(posedge clk_i)
    !rst_ni || ((u_dut.u_pi.u_p_mul.part_valid_q == (|u_dut.stage_q[6:3]))
                && (u_dut.u_pi.u_q_mul.part_valid_q == (|u_dut.stage_q[6:3]))
                && (u_dut.u_pi.u_p_mul.product_valid_q == u_dut.stage_q[7])
                && (u_dut.u_pi.u_q_mul.product_valid_q == u_dut.stage_q[7])
                && (u_dut.u_pi.term_valid_q == u_dut.stage_q[8])
                && (u_dut.u_pi.integral_sum_valid_q == u_dut.stage_q[9])
                && (u_dut.u_pi.freq_sum_valid_q == u_dut.stage_q[10])));
  a_servo_result_valids : assert property (@(posedge clk_i)
    !rst_ni || ((!u_dut.freq_holdover_q || freq_valid)
                && (!step_valid || u_dut.stage_q[5])
                && (freq_valid == (u_dut.freq_holdover_q || (u_dut.stage_q[LAST_STAGE]
                                                              && u_dut.pi_q && kept_q)))));
  a_servo_changes_bound : assert property (@(posedge clk_i)
    !rst_ni || (age_q == '1) || (changes_q <= age_q));
  a_servo_epoch_count : assert property (@(posedge clk_i)
    !rst_ni || (age_q == '1) || (epoch_q == take_epoch_q + EPOCH_W'(changes)));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_servo_step_applied : cover property (@(posedge clk_i) rst_ni && step_applied);
  c_servo_freq_applied : cover property (@(posedge clk_i)
    rst_ni && freq_applied && !holdover_update);
  c_servo_step_dropped : cover property (@(posedge clk_i)
    rst_ni && step_valid && moved && cfg_i.enable);

  // verilog_format: on

endmodule
