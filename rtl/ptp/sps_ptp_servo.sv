// =============================================================================
// sps_ptp_servo.sv : delay filter, PI controller and lock states
// =============================================================================

module sps_ptp_servo
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ptp_servo_cfg_t                 cfg_i,
    input logic                           clear_i,
    input logic           [  EPOCH_W-1:0] epoch_i,
    input logic           [SYS_OUT_W-1:0] sys_time_i,
    input logic           [   FREQ_W-1:0] freq_i,

    input logic        sample_valid_i,
    input ptp_sample_t sample_i,

    // Results to the clock
    output logic      step_valid_o,
    output ptp_step_t step_o,
    output logic      freq_valid_o,
    output ptp_freq_t freq_o,

    // Status
    output ptp_servo_state_e              state_o,
    output logic                          filter_loaded_o,
    output logic             [  CF_W-1:0] offset_o,
    output logic             [  CF_W-1:0] delay_o,
    output logic             [FREQ_W-1:0] integral_o,
    output logic             [FREQ_W-1:0] freq_word_o,

    output ptp_servo_events_t events_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Schedule and widths
  // ===========================================================================

  // Cycles after the take: the stage that decides, the one that writes the
  // filter, and the one that presents the frequency word. The sample stays
  // in processing until the last of them.
  localparam int unsigned DECIDE_STAGE = 4;
  localparam int unsigned FILTER_STAGE = 5;
  localparam int unsigned LAST_STAGE = 11;

  localparam int unsigned HALF_W = CF_W / 2;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned RUN_W = 3;
  localparam int unsigned LOCK_RUN_W = 8;
  localparam int unsigned THRESHOLDS = 4;
  localparam int unsigned THRESHOLD_W = 32;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned FILTER_SHIFT_W = 3;

  localparam logic signed [CF_W-1:0] NEAR_LIMIT = CF_W'(1) <<< 47;

  typedef enum logic [1:0] {
    THR_STEP    = 2'd0,
    THR_LOCK    = 2'd1,
    THR_UNLOCK  = 2'd2,
    THR_OUTLIER = 2'd3
  } threshold_e;

  // ===========================================================================
  // State
  // ===========================================================================

  ptp_servo_state_e                  state_q;
  logic             [      CF_W-1:0] filter_q;
  logic                              loaded_q;
  logic             [     RUN_W-1:0] reject_run_q;
  logic             [    FREQ_W-1:0] integral_q;
  logic             [    FREQ_W-1:0] freq_word_q;
  logic             [LOCK_RUN_W-1:0] lock_run_q;
  logic             [     RUN_W-1:0] beyond_run_q;
  logic             [ SYS_OUT_W-1:0] last_sync_q;
  logic             [      CF_W-1:0] offset_q;
  logic             [      CF_W-1:0] delay_q;

  logic             [  LAST_STAGE:1] stage_q;
  logic                              busy;

  assign busy = |stage_q;

  // The clamp for an enable comes from a registered copy of the register
  logic [FREQ_MAX_W-1:0] limit;
  logic [FREQ_MAX_W-1:0] limit_q;

  assign limit = (cfg_i.freq_max > FREQ_MAX_LIMIT) ? FREQ_MAX_LIMIT : cfg_i.freq_max;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else begin
      limit_q <= limit;
    end
  end

  // ===========================================================================
  // Sample take, clear, enable and holdover
  // ===========================================================================

  logic             take;
  logic             take_stale;
  logic             replaced;
  logic             stale_drop;
  ptp_sample_t      wait_sample;
  logic             clear_apply;
  logic             disable_apply;
  logic             enable_apply;
  ptp_servo_state_e control_state;
  logic             holdover_apply;
  logic             holdover_refresh;
  logic             results_kept;

  sps_ptp_servo_control u_control (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (cfg_i.enable),
      .holdover_timeout_i(cfg_i.holdover_timeout),
      .clear_i           (clear_i),
      .epoch_i           (epoch_i),
      .sys_time_i        (sys_time_i),
      .sample_valid_i    (sample_valid_i),
      .sample_i          (sample_i),
      .busy_i            (busy),
      .state_i           (state_q),
      .last_sync_i       (last_sync_q),
      .take_o            (take),
      .take_stale_o      (take_stale),
      .replaced_o        (replaced),
      .stale_drop_o      (stale_drop),
      .wait_o            (wait_sample),
      .clear_apply_o     (clear_apply),
      .disable_apply_o   (disable_apply),
      .enable_apply_o    (enable_apply),
      .control_state_o   (control_state),
      .holdover_apply_o  (holdover_apply),
      .holdover_refresh_o(holdover_refresh),
      .results_kept_o    (results_kept)
  );

  // ===========================================================================
  // Configuration at take
  // ===========================================================================

  // A sample is processed with the configuration of its take cycle, so a
  // write during the processing acts from the next sample on
  logic [    THRESHOLDS-1:0][THRESHOLD_W-1:0] threshold_q;
  logic [    FREQ_MAX_W-1:0]                  sample_limit_q;
  logic [        GAIN_W-1:0]                  kp_q;
  logic [        GAIN_W-1:0]                  ki_q;
  logic [       SHIFT_W-1:0]                  gain_shift_q;
  logic [FILTER_SHIFT_W-1:0]                  filter_shift_q;
  logic [    LOCK_RUN_W-1:0]                  lock_count_q;
  logic                                       step_in_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q    <= '0;
      sample_limit_q <= '0;
      kp_q           <= '0;
      ki_q           <= '0;
      gain_shift_q   <= '0;
      filter_shift_q <= '0;
      lock_count_q   <= '0;
      step_in_lock_q <= 1'b0;
    end else if (take) begin
      threshold_q[THR_STEP]    <= cfg_i.step_threshold;
      threshold_q[THR_LOCK]    <= cfg_i.lock_threshold;
      threshold_q[THR_UNLOCK]  <= cfg_i.unlock_threshold;
      threshold_q[THR_OUTLIER] <= cfg_i.outlier_threshold;
      sample_limit_q           <= limit;
      kp_q                     <= cfg_i.kp;
      ki_q                     <= cfg_i.ki;
      gain_shift_q             <= cfg_i.gain_shift;
      filter_shift_q           <= cfg_i.filter_shift;
      lock_count_q             <= cfg_i.lock_count;
      step_in_lock_q           <= cfg_i.step_in_lock;
    end
  end

  // ===========================================================================
  // Stage 0: operands of the sample taken
  // ===========================================================================

  ptp_sample_kind_e               kind_q;
  logic                           far_q;
  logic             [  SEC_W-1:0] far_sec_q;
  logic             [   NS_W-1:0] far_ns_q;
  logic             [EPOCH_W-1:0] sample_epoch_q;
  logic                           negative_q;
  logic             [   CF_W-1:0] minuend_q;
  logic             [   CF_W-1:0] subtrahend_q;

  logic                           wait_sync;
  logic                           wait_negative;

  assign wait_sync     = wait_sample.kind == SAMPLE_SYNC;
  assign wait_negative = wait_sample.value[CF_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q     <= '0;
      last_sync_q <= '0;
    end else begin
      stage_q <= {stage_q[LAST_STAGE-1:1], take};
      if (take && wait_sync) begin
        last_sync_q <= sys_time_i;
      end
    end
  end

  // A delay sample is compared with the filter, a sync sample with D
  always_ff @(posedge clk_i) begin
    if (take) begin
      kind_q         <= wait_sample.kind;
      far_q          <= wait_sample.far;
      far_sec_q      <= wait_sample.far_sec;
      far_ns_q       <= wait_sample.far_ns;
      sample_epoch_q <= wait_sample.epoch;
      negative_q     <= wait_negative;
      minuend_q      <= (!wait_sync && wait_negative) ? '0 : wait_sample.value;
      if (wait_sync && !loaded_q) begin
        subtrahend_q <= CF_W'({cfg_i.initial_delay, {TS_FRAC_W{1'b0}}});
      end else begin
        subtrahend_q <= filter_q;
      end
    end
  end

  // ===========================================================================
  // Stages 1 to 3: offset, its negation and thresholds
  // ===========================================================================

  logic [    HALF_W-1:0] difference_low;
  logic [      CF_W-1:0] difference;
  logic [      CF_W-1:0] negation;
  logic [THRESHOLDS-1:0] above;
  logic [THRESHOLDS-1:0] below;

  sps_ptp_servo_offset #(
      .THRESHOLDS(THRESHOLDS)
  ) u_offset (
      .clk_i           (clk_i),
      .stage_i         (stage_q[3:1]),
      .minuend_i       (minuend_q),
      .subtrahend_i    (subtrahend_q),
      .threshold_i     (threshold_q),
      .difference_low_o(difference_low),
      .difference_o    (difference),
      .negation_o      (negation),
      .above_o         (above),
      .below_o         (below)
  );

  logic beyond_step;
  logic beyond_lock;
  logic beyond_unlock;
  logic outlier;

  assign beyond_step   = above[THR_STEP] || below[THR_STEP];
  assign beyond_lock   = above[THR_LOCK] || below[THR_LOCK];
  assign beyond_unlock = above[THR_UNLOCK] || below[THR_UNLOCK];
  assign outlier       = above[THR_OUTLIER];

  // ===========================================================================
  // Step value
  // ===========================================================================

  logic [ SEC_W-1:0] step_sec;
  logic [  NS_W-1:0] step_ns;
  logic [FRAC_W-1:0] step_frac;

  sps_ptp_servo_step u_step (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .far_load_i (stage_q[1]),
      .far_sec_i  (far_sec_q),
      .far_ns_i   (far_ns_q),
      .near_load_i(stage_q[3]),
      .value_i    (negation),
      .far_i      (far_q),
      .sec_o      (step_sec),
      .ns_o       (step_ns),
      .frac_o     (step_frac)
  );

  // ===========================================================================
  // PI update
  // ===========================================================================

  logic               chunk_valid;
  logic [CHUNK_W-1:0] chunk;
  logic               integral_valid;
  logic [ FREQ_W-1:0] integral_new;
  logic               pi_freq_valid;
  logic [ FREQ_W-1:0] pi_freq;

  // The low chunks are ready a cycle before the high half
  always_comb begin
    chunk_valid = |stage_q[5:2];
    if (stage_q[2]) begin
      chunk = difference_low[CHUNK_W-1:0];
    end else if (stage_q[3]) begin
      chunk = difference[2*CHUNK_W-1:CHUNK_W];
    end else if (stage_q[4]) begin
      chunk = difference[3*CHUNK_W-1:2*CHUNK_W];
    end else begin
      chunk = difference[4*CHUNK_W-1:3*CHUNK_W];
    end
  end

  sps_ptp_servo_pi #(
      .CHUNK_W(CHUNK_W)
  ) u_pi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .chunk_valid_i   (chunk_valid),
      .chunk_first_i   (stage_q[2]),
      .chunk_last_i    (stage_q[5]),
      .chunk_i         (chunk),
      .kp_i            (kp_q),
      .ki_i            (ki_q),
      .shift_i         (gain_shift_q),
      .limit_i         (sample_limit_q),
      .integral_i      (integral_q),
      .integral_valid_o(integral_valid),
      .integral_o      (integral_new),
      .freq_valid_o    (pi_freq_valid),
      .freq_o          (pi_freq)
  );

  // ===========================================================================
  // Stage 4: decision
  // ===========================================================================

  ptp_servo_state_e                  decide_state;
  logic                              decide_loaded;
  logic             [     RUN_W-1:0] decide_reject_run;
  logic             [LOCK_RUN_W-1:0] decide_lock_run;
  logic             [     RUN_W-1:0] decide_beyond_run;
  logic                              decide_step;
  logic                              decide_pi;
  logic                              decide_load;
  logic                              decide_update;
  logic                              event_far;
  logic                              event_negative;
  logic                              event_outlier;
  logic                              event_unlock;

  always_comb begin
    logic account;
    logic in_lock;

    decide_state      = state_q;
    decide_loaded     = loaded_q;
    decide_reject_run = reject_run_q;
    decide_lock_run   = lock_run_q;
    decide_beyond_run = beyond_run_q;
    decide_step       = 1'b0;
    decide_pi         = 1'b0;
    decide_load       = 1'b0;
    decide_update     = 1'b0;
    event_far         = 1'b0;
    event_negative    = 1'b0;
    event_outlier     = 1'b0;
    event_unlock      = 1'b0;
    account           = 1'b0;
    in_lock           = 1'b0;

    if (kind_q == SAMPLE_DELAY) begin
      // Delay filter
      if (far_q) begin
        event_far = 1'b1;
      end else if (negative_q && (state_q == SERVO_LOCKED)) begin
        event_negative = 1'b1;
      end else if (!loaded_q) begin
        decide_load       = 1'b1;
        decide_loaded     = 1'b1;
        decide_reject_run = '0;
      end else if (outlier) begin
        event_outlier = 1'b1;
        if (reject_run_q == '1) begin
          decide_loaded     = 1'b0;
          decide_reject_run = '0;
        end else begin
          decide_reject_run = reject_run_q + 1'b1;
        end
      end else begin
        decide_update     = 1'b1;
        decide_reject_run = '0;
      end
    end else begin
      if (decide_state == SERVO_HOLDOVER) begin
        decide_state = SERVO_LOCKING;
      end

      if (far_q) begin
        // Far sample
        event_far = 1'b1;
        if ((decide_state == SERVO_LOCKING) || (decide_state == SERVO_LOCKED)) begin
          decide_state = SERVO_UNLOCKED;
          event_unlock = 1'b1;
        end
        decide_step       = 1'b1;
        decide_lock_run   = '0;
        decide_beyond_run = '0;
      end else begin
        // Run of offsets beyond the step threshold
        in_lock = (decide_state == SERVO_LOCKING) || (decide_state == SERVO_LOCKED);
        if (in_lock && beyond_step) begin
          if (beyond_run_q == '1) begin
            decide_state      = SERVO_UNLOCKED;
            event_unlock      = 1'b1;
            decide_beyond_run = '0;
            decide_lock_run   = '0;
          end else begin
            decide_beyond_run = beyond_run_q + 1'b1;
          end
        end else if (!beyond_step) begin
          decide_beyond_run = '0;
        end

        // Step or PI
        if (decide_state == SERVO_UNLOCKED) begin
          if (beyond_step) begin
            decide_step = 1'b1;
          end else if (loaded_q) begin
            decide_state    = SERVO_LOCKING;
            decide_lock_run = '0;
            if (beyond_lock) begin
              decide_step = 1'b1;
            end else begin
              decide_pi = 1'b1;
              account   = 1'b1;
            end
          end else begin
            decide_pi = 1'b1;
          end
        end else if (step_in_lock_q && beyond_step) begin
          decide_step     = 1'b1;
          decide_lock_run = '0;
        end else begin
          decide_pi = 1'b1;
          account   = 1'b1;
        end

        // Lock accounting
        if (account && (decide_state == SERVO_LOCKING)) begin
          if (beyond_lock) begin
            decide_lock_run = '0;
          end else if (decide_lock_run != '1) begin
            decide_lock_run = decide_lock_run + 1'b1;
          end
          if (decide_lock_run >= lock_count_q) begin
            decide_state = SERVO_LOCKED;
          end
        end else if (account && (decide_state == SERVO_LOCKED) && beyond_unlock) begin
          decide_state    = SERVO_LOCKING;
          decide_lock_run = '0;
        end
      end
    end
  end

  logic decide;
  logic pi_q;
  logic load_q;
  logic update_q;

  assign decide = stage_q[DECIDE_STAGE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pi_q     <= 1'b0;
      load_q   <= 1'b0;
      update_q <= 1'b0;
    end else if (decide) begin
      pi_q     <= decide_pi;
      load_q   <= decide_load;
      update_q <= decide_update;
    end
  end

  // ===========================================================================
  // Stages 3 to 5: filter
  // ===========================================================================

  logic [CF_W-1:0] filter_move_q;
  logic [HALF_W:0] filter_low_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      filter_move_q <= $signed(difference) >>> filter_shift_q;
    end
    if (stage_q[4]) begin
      filter_low_q <= {1'b0, filter_q[HALF_W-1:0]} + {1'b0, filter_move_q[HALF_W-1:0]};
    end
  end

  // ===========================================================================
  // State registers
  // ===========================================================================

  logic [FREQ_W-1:0] enable_integral;

  always_comb begin
    logic signed [FREQ_W-1:0] word;
    logic signed [FREQ_W-1:0] bound;
    word  = $signed(freq_i);
    bound = $signed(FREQ_W'(limit_q));
    if (word > bound) begin
      enable_integral = bound;
    end else if (word < -bound) begin
      enable_integral = -bound;
    end else begin
      enable_integral = word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SERVO_DISABLED;
      loaded_q     <= 1'b0;
      reject_run_q <= '0;
      lock_run_q   <= '0;
      beyond_run_q <= '0;
      filter_q     <= '0;
      integral_q   <= '0;
      freq_word_q  <= '0;
      offset_q     <= '0;
      delay_q      <= '0;
    end else begin
      if (decide) begin
        state_q      <= decide_state;
        loaded_q     <= decide_loaded;
        reject_run_q <= decide_reject_run;
        lock_run_q   <= decide_lock_run;
        beyond_run_q <= decide_beyond_run;
      end else begin
        state_q <= holdover_apply ? SERVO_HOLDOVER : control_state;
        if (clear_apply || enable_apply) begin
          loaded_q     <= 1'b0;
          reject_run_q <= '0;
          lock_run_q   <= '0;
          beyond_run_q <= '0;
        end
      end

      if (decide && (kind_q == SAMPLE_SYNC) && !far_q) begin
        offset_q <= difference;
        delay_q  <= subtrahend_q;
      end

      if (stage_q[FILTER_STAGE] && load_q) begin
        filter_q <= minuend_q;
      end else if (stage_q[FILTER_STAGE] && update_q) begin
        filter_q <= {
          filter_q[CF_W-1:HALF_W] + filter_move_q[CF_W-1:HALF_W] + HALF_W'(filter_low_q[HALF_W]),
          filter_low_q[HALF_W-1:0]
        };
      end

      if (enable_apply) begin
        integral_q <= enable_integral;
      end else if (integral_valid && pi_q) begin
        integral_q <= integral_new;
      end

      if (holdover_apply) begin
        freq_word_q <= integral_q;
      end else if (pi_freq_valid && pi_q) begin
        freq_word_q <= pi_freq;
      end
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  logic      step_valid_q;
  ptp_step_t step_q;
  logic      freq_valid_q;
  logic      freq_holdover_q;
  ptp_freq_t freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q    <= 1'b0;
      freq_valid_q    <= 1'b0;
      freq_holdover_q <= 1'b0;
    end else begin
      step_valid_q <= decide && decide_step && results_kept;
      freq_valid_q <= holdover_apply || holdover_refresh || (pi_freq_valid && pi_q && results_kept);
      freq_holdover_q <= holdover_apply || holdover_refresh;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide && decide_step) begin
      step_q.sec   <= step_sec;
      step_q.ns    <= step_ns;
      step_q.frac  <= step_frac;
      step_q.epoch <= sample_epoch_q;
    end
    if (holdover_apply || holdover_refresh) begin
      freq_q.word <= integral_q;
    end else if (pi_freq_valid) begin
      freq_q.word  <= pi_freq;
      freq_q.epoch <= sample_epoch_q;
    end
  end

  // A holdover update takes the epoch of the cycle in which the clock sees it
  assign step_valid_o    = step_valid_q;
  assign step_o          = step_q;
  assign freq_valid_o    = freq_valid_q;
  assign freq_o          = '{word: freq_q.word, epoch: freq_holdover_q ? epoch_i : freq_q.epoch};

  assign state_o         = state_q;
  assign filter_loaded_o = loaded_q;
  assign offset_o        = offset_q;
  assign delay_o         = delay_q;
  assign integral_o      = integral_q;
  assign freq_word_o     = freq_word_q;

  // ===========================================================================
  // Events
  // ===========================================================================

  ptp_servo_events_t events_q;
  ptp_servo_state_e  state_d;

  assign state_d = decide ? decide_state : (holdover_apply ? SERVO_HOLDOVER : control_state);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.sample_taken    <= take;
      events_q.sample_replaced <= replaced;
      events_q.sample_stale    <= stale_drop || take_stale;
      events_q.delay_outlier   <= decide && event_outlier;
      events_q.delay_negative  <= decide && event_negative;
      events_q.far_sample      <= decide && event_far;
      events_q.step            <= decide && decide_step && results_kept;
      events_q.state_change    <= (state_d != state_q) || (disable_apply && enable_apply);
      events_q.unlock          <= decide && event_unlock;
    end
  end

  assign events_o = events_q;

  // Only positive outliers are rejected
  logic unused_outlier;

  assign unused_outlier = ^{below[THR_OUTLIER], difference_low[HALF_W-1:CHUNK_W]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  `SPS_ASSERT_KNOWN(a_servo_sample_valid_known, sample_valid_i)
  `SPS_ASSERT_KNOWN(a_servo_clear_known, clear_i)
  `SPS_ASSERT_KNOWN(a_servo_epoch_known, epoch_i)
  `SPS_ASSERT(a_servo_sample_known, sample_valid_i |-> !$isunknown(sample_i))
  `SPS_ASSERT(a_servo_near_range,
              sample_valid_i && !sample_i.far |-> ($signed(sample_i.value) < NEAR_LIMIT)
                                                 && ($signed(sample_i.value) >= -NEAR_LIMIT))
  `SPS_ASSERT(a_servo_filter_range, !filter_q[CF_W-1] && (filter_q < NEAR_LIMIT))
  `SPS_ASSERT(a_servo_integral_range,
              ($signed(integral_q) <= $signed(FREQ_W'(FREQ_MAX_LIMIT)))
              && ($signed(integral_q) >= -$signed(FREQ_W'(FREQ_MAX_LIMIT))))
  `SPS_ASSERT(a_servo_one_in_processing, $onehot0(stage_q))
  `SPS_ASSERT(a_servo_state_known,
              (state_q == SERVO_DISABLED) || (state_q == SERVO_UNLOCKED)
              || (state_q == SERVO_LOCKING) || (state_q == SERVO_LOCKED)
              || (state_q == SERVO_HOLDOVER))
  `SPS_ASSERT(a_servo_step_latency, step_valid_o |-> stage_q[DECIDE_STAGE+1])
  `SPS_ASSERT(a_servo_freq_latency, freq_valid_o && !freq_holdover_q |-> stage_q[LAST_STAGE])
  `SPS_ASSERT(a_servo_take_epoch, take |=> sample_epoch_q == $past(epoch_i))
  `SPS_ASSERT(a_servo_step_epoch, step_valid_o |-> step_o.epoch == sample_epoch_q)
  `SPS_ASSERT(a_servo_freq_epoch,
              freq_valid_o && !freq_holdover_q |-> freq_o.epoch == sample_epoch_q)
  `SPS_ASSERT(a_servo_step_ns, step_valid_o |-> step_o.ns < NS_PER_SEC)
  `SPS_ASSERT(a_servo_step_event, events_o.step == step_valid_o)
  `SPS_ASSERT(a_servo_disabled_idle, (state_q == SERVO_DISABLED) |-> !busy && !take)
  `SPS_ASSERT(a_servo_refresh_word, holdover_refresh |-> freq_word_q == integral_q)
  `SPS_ASSERT(a_servo_no_result_disabled, step_valid_o || (freq_valid_o && !freq_holdover_q)
                                          |-> $past(cfg_i.enable))

  // verilog_format: on

endmodule
