// =============================================================================
// sps_ptp_servo_control.sv : sample take, enable, clear and holdover
// =============================================================================

module sps_ptp_servo_control
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 enable_i,
    input logic [         31:0] holdover_timeout_i,
    input logic                 clear_i,
    input logic [  EPOCH_W-1:0] epoch_i,
    input logic [SYS_OUT_W-1:0] sys_time_i,

    input logic        sample_valid_i,
    input ptp_sample_t sample_i,

    // Servo state
    input logic                             busy_i,
    input ptp_servo_state_e                 state_i,
    input logic             [SYS_OUT_W-1:0] last_sync_i,

    // Sample taken
    output logic        take_o,
    output logic        take_stale_o,
    output logic        replaced_o,
    output logic        stale_drop_o,
    output ptp_sample_t wait_o,

    // State changes
    output logic             clear_apply_o,
    output logic             disable_apply_o,
    output logic             enable_apply_o,
    output ptp_servo_state_e control_state_o,
    output logic             holdover_apply_o,
    output logic             holdover_refresh_o,
    output logic             results_kept_o
);

  `include "sps_assert.svh"

  localparam int unsigned TAKE_GAP = 64;
  localparam int unsigned GAP_W = $clog2(TAKE_GAP);
  localparam int unsigned HALF_W = SYS_OUT_W / 2;
  localparam int unsigned HOLD_SHIFT = 26;
  localparam int unsigned ELAPSED_W = SYS_OUT_W - HOLD_SHIFT;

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
  assign clear_apply = !busy_i && (clear_i || clear_pending_q);
  assign disable_apply = !busy_i && (!enable_i || disable_pending_q) && (state_i != SERVO_DISABLED);
  assign enable_apply = !busy_i && enable_i && ((state_i == SERVO_DISABLED) || disable_apply);

  always_comb begin
    control_state = state_i;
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

  assign holdover_apply = !busy_i && holdover_cond_q
                       && ((control_state == SERVO_LOCKING) || (control_state == SERVO_LOCKED));

  // A step in flight when the holdover update was sent makes the clock drop
  // it as stale, so f = i is sent again after every epoch change in HOLDOVER
  logic holdover_refresh;

  assign holdover_refresh = !busy_i && epoch_change && (state_i == SERVO_HOLDOVER)
                         && (control_state == SERVO_HOLDOVER);

  // The results of a sample whose processing saw ENABLE clear are withheld,
  // even if ENABLE is set again before they are due
  logic results_kept;

  assign results_kept = enable_i && !disable_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q           <= '0;
      clear_pending_q   <= 1'b0;
      disable_pending_q <= 1'b0;
    end else begin
      epoch_q           <= epoch_i;
      clear_pending_q   <= busy_i && (clear_i || clear_pending_q);
      disable_pending_q <= busy_i && (!enable_i || disable_pending_q);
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
      hold_low_q <= {1'b0, sys_time_i[HALF_W-1:0]} - {1'b0, last_sync_i[HALF_W-1:0]};
      hold_sys_high_q <= sys_time_i[SYS_OUT_W-1:HALF_W];
      hold_elapsed_q <= {
        hold_sys_high_q - last_sync_i[SYS_OUT_W-1:HALF_W] - HALF_W'(hold_low_q[HALF_W]),
        hold_low_q[HALF_W-1:HOLD_SHIFT]
      };
      holdover_cond_q <= hold_elapsed_q >= ELAPSED_W'(holdover_timeout_i);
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

  assign wait_kept = wait_valid_q && enable_i && !clear_i && !epoch_change;
  assign stale_drop = wait_valid_q && enable_i && !clear_i && epoch_change;
  assign take_ready = wait_kept && !busy_i && (gap_q == '1) && (state_i != SERVO_DISABLED)
                   && !disable_pending_q && !clear_apply && !disable_apply && !enable_apply;
  assign take = take_ready && (wait_q.epoch == epoch_i);
  assign take_stale = take_ready && (wait_q.epoch != epoch_i);
  assign incoming = sample_valid_i && enable_i;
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

  assign take_o             = take;
  assign take_stale_o       = take_stale;
  assign replaced_o         = replaced;
  assign stale_drop_o       = stale_drop;
  assign wait_o             = wait_q;

  assign clear_apply_o      = clear_apply;
  assign disable_apply_o    = disable_apply;
  assign enable_apply_o     = enable_apply;
  assign control_state_o    = control_state;
  assign holdover_apply_o   = holdover_apply;
  assign holdover_refresh_o = holdover_refresh;
  assign results_kept_o     = results_kept;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  `SPS_ASSERT(a_servo_take_idle, take |-> !busy_i)
  `SPS_ASSERT(a_servo_take_gap, take |=> !take [* (TAKE_GAP - 1)])
  // verilog_format: on

endmodule
