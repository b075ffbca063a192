// =============================================================================
// sps_shaper_rate_tb.sv : long-run rate of one backlogged flow at full speed
// =============================================================================

// The cycle testbench drives the shaper from Python in every cycle, about
// 3,000 cycles a second, so its long-run rate check cannot reach the 200 ms
// that resolve 0.01 ppm at 100 Gb/s. This harness advances now, plays the
// playout stand-in of that check for one flow and writes each departure's
// ADT to a file, so the simulator runs without Python in the loop.

module sps_shaper_rate_tb
  import sps_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The flow and the run, held while start_i is high
    input logic              start_i,
    input logic [RATE_W-1:0] port_rate_i,
    input logic [       7:0] port_overhead_i,
    input logic [RATE_W-1:0] rate_x_i,
    input logic [RATE_W-1:0] rate_t_i,
    input logic [ TAU_W-1:0] tau_i,
    input logic [ LEN_W-1:0] length_i,
    input logic [      31:0] count_i,

    output logic              done_o,
    output logic [      31:0] departed_o,
    output logic [TIME_W-1:0] now_o
);

  localparam logic [FLOW_W-1:0] FLOW = FLOW_W'(100);
  localparam int unsigned FRAME_EXTRA = 14;

  // ===========================================================================
  // Time: 2 ns in eleven cycles of twelve and 3 ns in the twelfth, 480 MHz
  // ===========================================================================

  logic [TIME_W-1:0] now_q;
  logic [       3:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q  <= TIME_W'(1000);
      step_q <= '0;
    end else begin
      now_q  <= now_q + ((step_q == 4'd11) ? TIME_W'(3) : TIME_W'(2));
      step_q <= (step_q == 4'd11) ? '0 : step_q + 1'b1;
    end
  end

  assign now_o = now_q;

  // ===========================================================================
  // Shaper
  // ===========================================================================

  global_cfg_t  cfg;
  logic         param_valid;
  flow_params_t param;
  logic         release_valid;
  release_t     release_data;
  logic         credit_valid;
  logic [FLOW_W-1:0] credit_flow;
  logic         depart_valid;
  depart_t      depart;
  logic         free_valid;
  free_t        free;
  logic [NUM_FLOWS-1:0] holding;
  logic         disable_done_valid;
  logic [FLOW_W-1:0] disable_done_flow;
  logic         cnt_valid;
  shaper_count_t cnt;
  logic         init_done;

  always_comb begin
    cfg               = '0;
    cfg.port_rate     = port_rate_i;
    cfg.port_overhead = port_overhead_i;
    param             = '0;
    param.rate_x      = rate_x_i;
    param.rate_t      = rate_t_i;
    param.tau         = tau_i;
    param.nominal_len = length_i + LEN_W'(FRAME_EXTRA);
  end

  sps_shaper u_shaper (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .now_i               (now_q),
      .cfg_i               (cfg),
      .param_valid_i       (param_valid),
      .param_flow_i        (FLOW),
      .param_i             (param),
      .release_valid_i     (release_valid),
      .release_i           (release_data),
      .credit_valid_o      (credit_valid),
      .credit_flow_o       (credit_flow),
      .depart_valid_o      (depart_valid),
      .depart_o            (depart),
      .depart_ready_i      (1'b1),
      .free_valid_o        (free_valid),
      .free_o              (free),
      .free_ready_i        (1'b1),
      .holding_o           (holding),
      .disable_done_valid_o(disable_done_valid),
      .disable_done_flow_o (disable_done_flow),
      .cnt_valid_o         (cnt_valid),
      .cnt_o               (cnt),
      .init_done_o         (init_done)
  );

  // ===========================================================================
  // Playout stand-in
  // ===========================================================================

  // The parameters are written, ENABLE follows nine cycles later, and the
  // first packet one cycle after it. Each credit then releases the next
  // packet one to six cycles later, as in the cycle testbench.
  typedef enum logic [2:0] {
    S_IDLE,
    S_PARAM,
    S_QUIET,
    S_ENABLE,
    S_RUN
  } state_e;

  state_e      state_q;
  logic [ 3:0] quiet_q;
  logic [31:0] released_q;
  logic [31:0] departed_q;
  logic [ 7:0] wait_q;
  logic        armed_q;
  logic [15:0] lfsr_q;
  logic        release_now;

  assign release_now = (state_q == S_RUN) && armed_q && (wait_q == '0) && (released_q < count_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= S_IDLE;
      quiet_q    <= '0;
      released_q <= '0;
      wait_q     <= '0;
      armed_q    <= 1'b0;
      lfsr_q     <= 16'hACE1;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
      case (state_q)
        S_IDLE: begin
          if (start_i && init_done) begin
            state_q <= S_PARAM;
          end
        end
        S_PARAM: begin
          state_q <= S_QUIET;
          quiet_q <= '0;
        end
        S_QUIET: begin
          quiet_q <= quiet_q + 1'b1;
          if (quiet_q == 4'd8) begin
            state_q <= S_ENABLE;
          end
        end
        S_ENABLE: begin
          state_q <= S_RUN;
          armed_q <= 1'b1;
          wait_q  <= '0;
        end
        default: begin
          if (release_now) begin
            released_q <= released_q + 1'b1;
            armed_q    <= 1'b0;
          end else if (wait_q != '0) begin
            wait_q <= wait_q - 1'b1;
          end
          if (credit_valid && (credit_flow == FLOW)) begin
            armed_q <= 1'b1;
            wait_q  <= 8'(32'(lfsr_q[7:0]) % 6);
          end
        end
      endcase
    end
  end

  assign param_valid   = (state_q == S_PARAM);
  assign release_valid = (state_q == S_ENABLE) || release_now;

  always_comb begin
    release_data = '0;
    release_data.flow = FLOW;
    if (state_q == S_ENABLE) begin
      release_data.is_cmd = 1'b1;
      release_data.cmd    = FLOW_CMD_ENABLE;
    end else begin
      release_data.ext_seq      = released_q;
      release_data.slot         = SLOT_W'(released_q);
      release_data.length       = length_i;
      release_data.release_time = now_q;
    end
  end

  // ===========================================================================
  // Departures
  // ===========================================================================

  int file_q;

  initial begin
    string name;
    if (!$value$plusargs("adt_file=%s", name)) begin
      name = "adt.txt";
    end
    file_q = $fopen(name, "w");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departed_q <= '0;
    end else if (depart_valid) begin
      departed_q <= departed_q + 1'b1;
      $fdisplay(file_q, "%0d", depart.adt);
      if ((departed_q[11:0] == '1) || (departed_q + 1 >= count_i)) begin
        $fflush(file_q);
      end
    end
  end

  assign departed_o = departed_q;
  assign done_o     = (state_q == S_RUN) && (departed_q >= count_i);

  // Only the departure's time is read
  logic unused;

  assign unused = ^{credit_flow, depart.flow, depart.ext_seq, depart.slot, depart.length,
                    free_valid, free, holding, disable_done_valid, disable_done_flow, cnt_valid,
                    cnt};

endmodule
