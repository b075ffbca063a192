// =============================================================================
// sps_ptp_servo_sva.sv : servo result epochs for simulation
// =============================================================================

module sps_ptp_servo_sva
  import sps_ptp_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input ptp_servo_cfg_t               cfg_i,
    input logic           [EPOCH_W-1:0] epoch_i,
    input logic                         step_valid_o,
    input ptp_step_t                    step_o,
    input logic                         freq_valid_o,
    input ptp_freq_t                    freq_o,
    input logic                         take,
    input logic                         freq_holdover_q
);

  // ===========================================================================
  // Epoch of the last take and changes since
  // ===========================================================================

  // A result leaves within RESULT_WINDOW cycles of its take, fewer than the
  // 16 changes that bring an epoch back
  localparam int unsigned RESULT_WINDOW = 15;
  localparam int unsigned AGE_W = 5;

  logic [EPOCH_W-1:0] take_epoch_q;
  logic [EPOCH_W-1:0] previous_epoch_q;
  logic               moved_q;
  logic [  AGE_W-1:0] age_q;
  logic               moved;

  assign moved = moved_q || (epoch_i != previous_epoch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_epoch_q     <= '0;
      previous_epoch_q <= '0;
      moved_q          <= 1'b0;
      age_q            <= '1;
    end else begin
      previous_epoch_q <= epoch_i;
      if (take) begin
        take_epoch_q <= epoch_i;
        moved_q      <= 1'b0;
        age_q        <= '0;
      end else begin
        moved_q <= moved;
        if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
      end
    end
  end

  logic sample_result;

  assign sample_result = step_valid_o || (freq_valid_o && !freq_holdover_q);

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every step and PI update carries the epoch of its take
  a_servo_step_take_epoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_o |-> step_o.epoch == take_epoch_q);
  a_servo_freq_take_epoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
    freq_valid_o && !freq_holdover_q |-> freq_o.epoch == take_epoch_q);

  // and leaves within the window
  a_servo_result_window : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_result |-> 32'(age_q) < RESULT_WINDOW);

  // A result that the clock would apply saw no change of epoch since its take
  a_servo_step_not_after_change : assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_o && (step_o.epoch == epoch_i) |-> !moved);
  a_servo_freq_not_after_change : assert property (@(posedge clk_i) disable iff (!rst_ni)
    freq_valid_o && !freq_holdover_q && (freq_o.epoch == epoch_i) |-> !moved);

  // A holdover update is always current
  a_servo_holdover_current : assert property (@(posedge clk_i) disable iff (!rst_ni)
    freq_valid_o && freq_holdover_q |-> freq_o.epoch == epoch_i);

  // verilog_format: on

  logic unused_config;

  assign unused_config = ^{cfg_i, step_o.sec, step_o.ns, step_o.frac, freq_o.word};

endmodule

bind sps_ptp_servo sps_ptp_servo_sva u_servo_sva (.*);
