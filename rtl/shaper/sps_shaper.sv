// =============================================================================
// sps_shaper.sv : GCRA regulator and two-class EDD scheduler
// =============================================================================

module sps_shaper
  import sps_pkg::*;
  import sps_shaper_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic        [TIME_W-1:0] now_i,
  input global_cfg_t              cfg_i,

  // Parameters
  input logic                      param_valid_i,
  input logic         [FLOW_W-1:0] param_flow_i,
  input flow_params_t              param_i,

  // Playout
  input  logic                  release_valid_i,
  input  release_t              release_i,
  output logic                  credit_valid_o,
  output logic     [FLOW_W-1:0] credit_flow_o,

  // Egress
  output logic    depart_valid_o,
  output depart_t depart_o,
  input  logic    depart_ready_i,

  // Merge
  output logic  free_valid_o,
  output free_t free_o,
  input  logic  free_ready_i,

  // Registers and statistics
  output logic          [NUM_FLOWS-1:0] holding_o,
  output logic                          disable_done_valid_o,
  output logic          [   FLOW_W-1:0] disable_done_flow_o,
  output logic                          cnt_valid_o,
  output shaper_count_t                 cnt_o,
  output logic                          init_done_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic              init_busy_q;
  logic [FLOW_W-1:0] init_addr_q;
  logic              timer_init_done;
  logic              edd_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == FLOW_W'(NUM_FLOWS - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q && timer_init_done && edd_init_done;

  // ===========================================================================
  // Parameters and released packets
  // ===========================================================================

  logic                      sched_param_valid;
  logic         [FLOW_W-1:0] sched_param_flow;
  sched_param_t              sched_param;
  logic                      buffer_valid;
  logic         [FLOW_W-1:0] buffer_flow;
  buffer_t                   buffer;
  logic                      event_valid;
  flow_event_t               flow_event;

  sps_shaper_release u_release (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_busy_i        (init_busy_q),
    .init_addr_i        (init_addr_q),
    .param_valid_i      (param_valid_i),
    .param_flow_i       (param_flow_i),
    .param_i            (param_i),
    .sched_param_valid_o(sched_param_valid),
    .sched_param_flow_o (sched_param_flow),
    .sched_param_o      (sched_param),
    .release_valid_i    (release_valid_i),
    .release_i          (release_i),
    .buffer_valid_o     (buffer_valid),
    .buffer_flow_o      (buffer_flow),
    .buffer_o           (buffer),
    .event_valid_o      (event_valid),
    .event_o            (flow_event)
  );

  // ===========================================================================
  // Regulator
  // ===========================================================================

  logic                depart_issue;
  logic   [FLOW_W-1:0] depart_flow;
  logic   [TIME_W-1:0] depart_adt;
  logic   [PROD_W-1:0] depart_period;
  logic   [PEAK_W-1:0] depart_peak;
  logic                admit_valid;
  entry_t              admit;
  logic                entry_valid;
  entry_t              entry;
  logic                arrive;

  assign arrive = release_valid_i && !release_i.is_cmd;

  sps_regulator u_regulator (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .now_i               (now_i),
    .init_busy_i         (init_busy_q),
    .init_addr_i         (init_addr_q),
    .timer_init_done_o   (timer_init_done),
    .arrive_valid_i      (arrive),
    .arrive_flow_i       (release_i.flow),
    .buffer_valid_i      (buffer_valid),
    .buffer_flow_i       (buffer_flow),
    .buffer_i            (buffer),
    .event_valid_i       (event_valid),
    .event_i             (flow_event),
    .param_valid_i       (sched_param_valid),
    .param_flow_i        (sched_param_flow),
    .param_i             (sched_param),
    .depart_issue_i      (depart_issue),
    .depart_flow_i       (depart_flow),
    .depart_adt_i        (depart_adt),
    .depart_period_i     (depart_period),
    .depart_peak_i       (depart_peak),
    .admit_valid_o       (admit_valid),
    .admit_o             (admit),
    .entry_valid_o       (entry_valid),
    .entry_o             (entry),
    .credit_valid_o      (credit_valid_o),
    .credit_flow_o       (credit_flow_o),
    .free_valid_o        (free_valid_o),
    .free_o              (free_o),
    .free_ready_i        (free_ready_i),
    .holding_o           (holding_o),
    .disable_done_valid_o(disable_done_valid_o),
    .disable_done_flow_o (disable_done_flow_o)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  sps_scheduler u_scheduler (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .now_i          (now_i),
    .init_busy_i    (init_busy_q),
    .init_addr_i    (init_addr_q),
    .edd_init_done_o(edd_init_done),
    .port_rate_i    (cfg_i.port_rate),
    .port_overhead_i(cfg_i.port_overhead),
    .admit_valid_i  (admit_valid),
    .admit_i        (admit),
    .entry_valid_i  (entry_valid),
    .entry_i        (entry),
    .depart_issue_o (depart_issue),
    .depart_flow_o  (depart_flow),
    .depart_adt_o   (depart_adt),
    .depart_period_o(depart_period),
    .depart_peak_o  (depart_peak),
    .depart_valid_o (depart_valid_o),
    .depart_o       (depart_o),
    .depart_ready_i (depart_ready_i),
    .cnt_valid_o    (cnt_valid_o),
    .cnt_o          (cnt_o)
  );

  // Only the port pacer reads the global configuration
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.rx_enable, cfg_i.buf_base, cfg_i.egress_latency, cfg_i.resync_k,
                        cfg_i.stale_window, cfg_i.leg_holdoff, cfg_i.map_limit};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_shaper_quiet_in_init, !init_done_o |-> !release_valid_i && !param_valid_i)
  `SPS_ASSERT(a_shaper_time_moves, $past(now_i) <= now_i)
  `SPS_ASSERT_KNOWN(a_shaper_init_known, init_done_o)

endmodule
