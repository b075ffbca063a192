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
  localparam int unsigned TAKE_GAP = 64;
  localparam int unsigned GAP_W = $clog2(TAKE_GAP);

  localparam int unsigned HALF_W = CF_W / 2;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned RUN_W = 3;
  localparam int unsigned LOCK_RUN_W = 8;
  localparam int unsigned THRESHOLDS = 4;
  localparam int unsigned THRESHOLD_W = 32;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned FILTER_SHIFT_W = 3;
  localparam int unsigned HOLD_SHIFT = 26;
  localparam int unsigned ELAPSED_W = SYS_OUT_W - HOLD_SHIFT;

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
  // Clear, enable and holdover, in cycles without a sample in processing
  // ===========================================================================

  logic             [EPOCH_W-1:0] epoch_q;
  logic                           epoch_change;
  logic                           clear_pending_q;
  logic                           disable_pending_q;
  logic                           clear_apply;
  logic                           disable_apply;
  logic                           enable_apply;
  logic                           holdover_cond_q;
  logic                           holdover_apply;
  ptp_servo_state_e               control_state;

  assign epoch_change = epoch_i != epoch_q;
  assign clear_apply = !busy && (clear_i || clear_pending_q);
  assign disable_apply = !busy && (!cfg_i.enable || disable_pending_q)
                      && (state_q != SERVO_DISABLED);
  assign enable_apply = !busy && cfg_i.enable && ((state_q == SERVO_DISABLED) || disable_apply);

  always_comb begin
    control_state = state_q;
    if (disable_apply) begin
      control_state = SERVO_DISABLED;
    end
    if (enable_apply) begin
      control_state = SERVO_UNLOCKED;
    end
    if (clear_apply && (control_state != SERVO_DISABLED)) begin
      control_state = SERVO_UNLOCKED;
    end
  end

  assign holdover_apply = !busy && holdover_cond_q
                       && ((control_state == SERVO_LOCKING) || (control_state == SERVO_LOCKED));

  // A step in flight when the holdover update was sent makes the clock drop
  // it as stale, so f = i is sent again after every epoch change in HOLDOVER
  logic holdover_refresh;

  assign holdover_refresh = !busy && epoch_change && (state_q == SERVO_HOLDOVER)
                         && (control_state == SERVO_HOLDOVER);

  // The results of a sample whose processing saw ENABLE clear are withheld,
  // even if ENABLE is set again before they are due
  logic results_kept;

  assign results_kept = cfg_i.enable && !disable_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q           <= '0;
      clear_pending_q   <= 1'b0;
      disable_pending_q <= 1'b0;
    end else begin
      epoch_q           <= epoch_i;
      clear_pending_q   <= busy && (clear_i || clear_pending_q);
      disable_pending_q <= busy && (!cfg_i.enable || disable_pending_q);
    end
  end

  // Holdover check on the system time of three cycles before, so that no
  // stage holds more than one 32-bit carry chain
  logic [     HALF_W:0] hold_low_q;
  logic [   HALF_W-1:0] hold_sys_high_q;
  logic [ELAPSED_W-1:0] hold_elapsed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_low_q      <= '0;
      hold_sys_high_q <= '0;
      hold_elapsed_q  <= '0;
      holdover_cond_q <= 1'b0;
    end else begin
      hold_low_q <= {1'b0, sys_time_i[HALF_W-1:0]} - {1'b0, last_sync_q[HALF_W-1:0]};
      hold_sys_high_q <= sys_time_i[SYS_OUT_W-1:HALF_W];
      hold_elapsed_q <= {
        hold_sys_high_q - last_sync_q[SYS_OUT_W-1:HALF_W] - HALF_W'(hold_low_q[HALF_W]),
        hold_low_q[HALF_W-1:HOLD_SHIFT]
      };
      holdover_cond_q <= hold_elapsed_q >= ELAPSED_W'(cfg_i.holdover_timeout);
    end
  end

  // ===========================================================================
  // Waiting sample and take
  // ===========================================================================

  logic                    wait_valid_q;
  ptp_sample_t             wait_q;
  logic        [GAP_W-1:0] gap_q;
  logic                    wait_kept;
  logic                    take_ready;
  logic                    take;
  logic                    take_stale;
  logic                    incoming;
  logic                    replaced;
  logic                    stale_drop;

  assign wait_kept = wait_valid_q && cfg_i.enable && !clear_i && !epoch_change;
  assign stale_drop = wait_valid_q && cfg_i.enable && !clear_i && epoch_change;
  assign take_ready = wait_kept && !busy && (gap_q == '1) && (state_q != SERVO_DISABLED)
                   && !disable_pending_q && !clear_apply && !disable_apply && !enable_apply;
  assign take = take_ready && (wait_q.epoch == epoch_i);
  assign take_stale = take_ready && (wait_q.epoch != epoch_i);
  assign incoming = sample_valid_i && cfg_i.enable;
  assign replaced = incoming && wait_kept && !take_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      gap_q        <= '1;
    end else begin
      wait_valid_q <= incoming || (wait_kept && !take_ready);
      if (take) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (incoming) begin
      wait_q <= sample_i;
    end
  end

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

  assign wait_sync     = wait_q.kind == SAMPLE_SYNC;
  assign wait_negative = wait_q.value[CF_W-1];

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
      kind_q         <= wait_q.kind;
      far_q          <= wait_q.far;
      far_sec_q      <= wait_q.far_sec;
      far_ns_q       <= wait_q.far_ns;
      sample_epoch_q <= wait_q.epoch;
      negative_q     <= wait_negative;
      minuend_q      <= (!wait_sync && wait_negative) ? '0 : wait_q.value;
      if (wait_sync && !loaded_q) begin
        subtrahend_q <= CF_W'({cfg_i.initial_delay, {TS_FRAC_W{1'b0}}});
      end else begin
        subtrahend_q <= filter_q;
      end
    end
  end

  // ===========================================================================
  // Stages 1 and 2: offset (or delay less filter) and its negation
  // ===========================================================================

  logic [HALF_W:0] difference_low_q;
  logic [HALF_W:0] negation_low_q;
  logic [CF_W-1:0] difference_q;
  logic [CF_W-1:0] negation_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      difference_low_q <= {1'b0, minuend_q[HALF_W-1:0]} - {1'b0, subtrahend_q[HALF_W-1:0]};
      negation_low_q   <= {1'b0, subtrahend_q[HALF_W-1:0]} - {1'b0, minuend_q[HALF_W-1:0]};
    end
    if (stage_q[2]) begin
      difference_q <= {
        minuend_q[CF_W-1:HALF_W] - subtrahend_q[CF_W-1:HALF_W] - HALF_W'(difference_low_q[HALF_W]),
        difference_low_q[HALF_W-1:0]
      };
      negation_q <= {
        subtrahend_q[CF_W-1:HALF_W] - minuend_q[CF_W-1:HALF_W] - HALF_W'(negation_low_q[HALF_W]),
        negation_low_q[HALF_W-1:0]
      };
    end
  end

  // ===========================================================================
  // Stages 2 and 3: thresholds, x beyond t is (t - x < 0) or (x + t < 0)
  // ===========================================================================

  logic [THRESHOLDS-1:0] above_borrow_q;
  logic [THRESHOLDS-1:0] below_carry_q;
  logic [THRESHOLDS-1:0] above_q;
  logic [THRESHOLDS-1:0] below_q;
  logic [THRESHOLDS-1:0] above_borrow;
  logic [THRESHOLDS-1:0] below_carry;
  logic [THRESHOLDS-1:0] above;
  logic [THRESHOLDS-1:0] below;

  always_comb begin
    for (int t = 0; t < THRESHOLDS; t++) begin
      logic [HALF_W:0] above_low;
      logic [HALF_W:0] below_low;
      logic [HALF_W:0] above_high;
      logic [HALF_W:0] below_high;
      above_low = {1'b0, threshold_q[t][15:0], 16'b0} - {1'b0, difference_low_q[HALF_W-1:0]};
      below_low = {1'b0, difference_low_q[HALF_W-1:0]} + {1'b0, threshold_q[t][15:0], 16'b0};
      above_high = {17'b0, threshold_q[t][31:16]}
                 - {difference_q[CF_W-1], difference_q[CF_W-1:HALF_W]}
                 - (HALF_W + 1)'(above_borrow_q[t]);
      below_high = {difference_q[CF_W-1], difference_q[CF_W-1:HALF_W]}
                 + {17'b0, threshold_q[t][31:16]}
                 + (HALF_W + 1)'(below_carry_q[t]);
      above_borrow[t] = above_low[HALF_W];
      below_carry[t] = below_low[HALF_W];
      above[t] = above_high[HALF_W];
      below[t] = below_high[HALF_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      above_borrow_q <= above_borrow;
      below_carry_q  <= below_carry;
    end
    if (stage_q[3]) begin
      above_q <= above;
      below_q <= below;
    end
  end

  logic beyond_step;
  logic beyond_lock;
  logic beyond_unlock;
  logic outlier;

  assign beyond_step   = above_q[THR_STEP] || below_q[THR_STEP];
  assign beyond_lock   = above_q[THR_LOCK] || below_q[THR_LOCK];
  assign beyond_unlock = above_q[THR_UNLOCK] || below_q[THR_UNLOCK];
  assign outlier       = above_q[THR_OUTLIER];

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
      .value_i    (negation_q),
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
      chunk = difference_low_q[CHUNK_W-1:0];
    end else if (stage_q[3]) begin
      chunk = difference_q[2*CHUNK_W-1:CHUNK_W];
    end else if (stage_q[4]) begin
      chunk = difference_q[3*CHUNK_W-1:2*CHUNK_W];
    end else begin
      chunk = difference_q[4*CHUNK_W-1:3*CHUNK_W];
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
      filter_move_q <= $signed(difference_q) >>> filter_shift_q;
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
        offset_q <= difference_q;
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
      events_q.step            <= decide && decide_step;
      events_q.state_change    <= (state_d != state_q) || (disable_apply && enable_apply);
      events_q.unlock          <= decide && event_unlock;
    end
  end

  assign events_o = events_q;

  // Only positive outliers are rejected
  logic unused_outlier;

  assign unused_outlier = below_q[THR_OUTLIER];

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
  `SPS_ASSERT(a_servo_take_idle, take |-> !busy)
  `SPS_ASSERT(a_servo_take_gap, take |=> !take [* (TAKE_GAP - 1)])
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
  `SPS_ASSERT(a_servo_disabled_idle, (state_q == SERVO_DISABLED) |-> !busy && !take)
  `SPS_ASSERT(a_servo_refresh_word, holdover_refresh |-> freq_word_q == integral_q)
  `SPS_ASSERT(a_servo_no_result_disabled, step_valid_o || (freq_valid_o && !freq_holdover_q)
                                          |-> $past(cfg_i.enable))

  // verilog_format: on

endmodule
