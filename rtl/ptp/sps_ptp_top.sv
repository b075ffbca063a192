// =============================================================================
// sps_ptp_top.sv : PTP boundary-clock timestamping and servo core
// =============================================================================

module sps_ptp_top
  import sps_ptp_pkg::*;
#(
  parameter int unsigned PORTS = 4
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Receive taps
  input  logic [PORTS-1:0][DATA_W-1:0]  rx_axis_tdata_i,
  input  logic [PORTS-1:0][KEEP_W-1:0]  rx_axis_tkeep_i,
  input  logic [PORTS-1:0]              rx_axis_tlast_i,
  input  logic [PORTS-1:0]              rx_axis_tuser_i,
  input  logic [PORTS-1:0]              rx_axis_tvalid_i,

  // Transmit paths, from the port logic
  input  logic [PORTS-1:0][DATA_W-1:0]  tx_in_axis_tdata_i,
  input  logic [PORTS-1:0][KEEP_W-1:0]  tx_in_axis_tkeep_i,
  input  logic [PORTS-1:0]              tx_in_axis_tlast_i,
  input  logic [PORTS-1:0]              tx_in_axis_tuser_i,
  input  logic [PORTS-1:0]              tx_in_axis_tvalid_i,
  output logic [PORTS-1:0]              tx_in_axis_tready_o,

  // Transmit paths, to the MACs
  output logic [PORTS-1:0][DATA_W-1:0]  tx_out_axis_tdata_o,
  output logic [PORTS-1:0][KEEP_W-1:0]  tx_out_axis_tkeep_o,
  output logic [PORTS-1:0]              tx_out_axis_tlast_o,
  output logic [PORTS-1:0]              tx_out_axis_tuser_o,
  output logic [PORTS-1:0]              tx_out_axis_tvalid_o,
  input  logic [PORTS-1:0]              tx_out_axis_tready_i,

  // External events, asynchronous
  input  logic [EXT_INPUTS-1:0]         ext_event_i,

  // Clock outputs
  output logic                          pps_o,
  output logic                          perout_o,
  output logic [SEC_W+NS_W-1:0]         ptp_time_o,
  output logic                          ptp_step_o,
  output logic [SYS_OUT_W-1:0]          sys_time_o,

  // Control
  input  logic [AXIL_ADDR_W-1:0]        s_axil_awaddr_i,
  input  logic [2:0]                    s_axil_awprot_i,
  input  logic                          s_axil_awvalid_i,
  output logic                          s_axil_awready_o,
  input  logic [AXIL_DATA_W-1:0]        s_axil_wdata_i,
  input  logic [3:0]                    s_axil_wstrb_i,
  input  logic                          s_axil_wvalid_i,
  output logic                          s_axil_wready_o,
  output logic [1:0]                    s_axil_bresp_o,
  output logic                          s_axil_bvalid_o,
  input  logic                          s_axil_bready_i,
  input  logic [AXIL_ADDR_W-1:0]        s_axil_araddr_i,
  input  logic [2:0]                    s_axil_arprot_i,
  input  logic                          s_axil_arvalid_i,
  output logic                          s_axil_arready_o,
  output logic [AXIL_DATA_W-1:0]        s_axil_rdata_o,
  output logic [1:0]                    s_axil_rresp_o,
  output logic                          s_axil_rvalid_o,
  input  logic                          s_axil_rready_i,

  output logic                          irq_o
);

`include "sps_assert.svh"

  localparam int unsigned SOURCES = 2 * PORTS + EXT_INPUTS;
  localparam int unsigned COUNT_W = $clog2(RECORD_QUEUE_DEPTH + 1);
  localparam int unsigned SLAVE_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  if (PORTS < 1 || PORTS > MAX_PORTS) begin : g_ports_check
    $error("PORTS must be 1 to 8");
  end

  // ===========================================================================
  // Reset and external events
  // ===========================================================================

  logic                  rst_n;
  logic [EXT_INPUTS-1:0] ext_event;

  sps_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // The synchronizers reset high, so a line held high across reset makes
  // no edge before it has been seen low
  for (genvar ext = 0; ext < EXT_INPUTS; ext++) begin : g_ext_sync
    sps_sync #(
      .RESET_VALUE (1'b1)
    ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .d_i    (ext_event_i[ext]),
      .q_o    (ext_event[ext])
    );
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  ptp_port_cfg_t [PORTS-1:0]      port_cfg;
  ptp_clock_cfg_t                 clock_cfg;
  ptp_perout_cfg_t                perout_cfg;
  ptp_ext_cfg_t                   ext_cfg;
  ptp_match_cfg_t                 match_cfg;
  ptp_servo_cfg_t                 servo_cfg;
  logic                           match_clear;
  logic                           clock_cmd_valid;
  ptp_clock_cmd_t                 clock_cmd;
  logic                           perout_arm;
  logic                           perout_disarm;
  logic                           perout_armed;

  // Clock outputs
  ptp_time_t                      time_now;
  ptp_time_t                      time_next;
  logic [SYS_W-1:0]               sys_time;
  logic [FREQ_W-1:0]              freq;
  logic                           snapshot_valid;
  ptp_tod_t                       snapshot_tod;
  logic [SYS_W-1:0]               snapshot_sys;
  ptp_clock_events_t              clock_events;
  logic [EXT_INPUTS-1:0]          ext_record_valid;
  ptp_record_t [EXT_INPUTS-1:0]   ext_record;

  // Ports
  logic [PORTS-1:0]               rx_record_valid;
  ptp_record_t [PORTS-1:0]        rx_record;
  logic [PORTS-1:0]               rx_msg_valid;
  ptp_msg_t [PORTS-1:0]           rx_msg;
  logic [PORTS-1:0]               rx_event;
  logic [PORTS-1:0]               rx_general;
  ptp_rx_ignore_t [PORTS-1:0]     rx_ignore;
  logic [PORTS-1:0]               tx_record_valid;
  ptp_record_t [PORTS-1:0]        tx_record;
  logic [PORTS-1:0]               tx_msg_valid;
  ptp_msg_t [PORTS-1:0]           tx_msg;
  logic [PORTS-1:0]               tx_event;
  logic [PORTS-1:0]               tx_one_step;
  logic [PORTS-1:0]               tx_one_step_ethernet;
  logic [PORTS-1:0]               tx_reset_drop;
  logic [PORTS-1:0]               tx_in_ready;
  logic [PORTS-1:0]               tx_out_valid;

  // Records
  logic [SOURCES-1:0]             record_valid;
  ptp_record_t [SOURCES-1:0]      record;
  logic                           head_valid;
  ptp_record_t                    head;
  logic                           pop;
  logic [COUNT_W-1:0]             record_count;
  logic [SOURCES-1:0]             record_drop;

  // Matcher and servo
  logic                           sample_valid;
  ptp_sample_t                    sample;
  ptp_match_events_t              match_events;
  logic                           servo_step_valid;
  ptp_step_t                      servo_step;
  logic                           servo_freq_valid;
  ptp_freq_t                      servo_freq;
  ptp_servo_state_e               servo_state;
  logic                           filter_loaded;
  logic [CF_W-1:0]                servo_offset;
  logic [CF_W-1:0]                servo_delay;
  logic [FREQ_W-1:0]              servo_integral;
  logic [FREQ_W-1:0]              servo_freq_word;
  ptp_servo_events_t              servo_events;

  sps_ptp_regs #(
    .PORTS (PORTS)
  ) u_regs (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .s_axil_awaddr_i        (s_axil_awaddr_i),
    .s_axil_awprot_i        (s_axil_awprot_i),
    .s_axil_awvalid_i       (s_axil_awvalid_i),
    .s_axil_awready_o       (s_axil_awready_o),
    .s_axil_wdata_i         (s_axil_wdata_i),
    .s_axil_wstrb_i         (s_axil_wstrb_i),
    .s_axil_wvalid_i        (s_axil_wvalid_i),
    .s_axil_wready_o        (s_axil_wready_o),
    .s_axil_bresp_o         (s_axil_bresp_o),
    .s_axil_bvalid_o        (s_axil_bvalid_o),
    .s_axil_bready_i        (s_axil_bready_i),
    .s_axil_araddr_i        (s_axil_araddr_i),
    .s_axil_arprot_i        (s_axil_arprot_i),
    .s_axil_arvalid_i       (s_axil_arvalid_i),
    .s_axil_arready_o       (s_axil_arready_o),
    .s_axil_rdata_o         (s_axil_rdata_o),
    .s_axil_rresp_o         (s_axil_rresp_o),
    .s_axil_rvalid_o        (s_axil_rvalid_o),
    .s_axil_rready_i        (s_axil_rready_i),
    .port_cfg_o             (port_cfg),
    .clock_cfg_o            (clock_cfg),
    .perout_cfg_o           (perout_cfg),
    .ext_cfg_o              (ext_cfg),
    .match_cfg_o            (match_cfg),
    .servo_cfg_o            (servo_cfg),
    .match_clear_o          (match_clear),
    .clock_cmd_valid_o      (clock_cmd_valid),
    .clock_cmd_o            (clock_cmd),
    .perout_arm_o           (perout_arm),
    .perout_disarm_o        (perout_disarm),
    .perout_armed_i         (perout_armed),
    .epoch_i                (time_now.epoch),
    .snapshot_tod_i         (snapshot_tod),
    .snapshot_sys_i         (snapshot_sys),
    .servo_state_i          (servo_state),
    .filter_loaded_i        (filter_loaded),
    .offset_i               (servo_offset),
    .delay_i                (servo_delay),
    .integral_i             (servo_integral),
    .servo_freq_i           (servo_freq_word),
    .head_valid_i           (head_valid),
    .head_i                 (head),
    .pop_o                  (pop),
    .record_count_i         (record_count),
    .record_drop_i          (record_drop),
    .rx_event_i             (rx_event),
    .rx_general_i           (rx_general),
    .rx_ignore_i            (rx_ignore),
    .tx_event_i             (tx_event),
    .tx_one_step_i          (tx_one_step),
    .tx_one_step_ethernet_i (tx_one_step_ethernet),
    .tx_reset_drop_i        (tx_reset_drop),
    .match_events_i         (match_events),
    .servo_events_i         (servo_events),
    .clock_events_i         (clock_events),
    .ext_event_i            (ext_record_valid),
    .irq_o                  (irq_o)
  );

  // ===========================================================================
  // Clock
  // ===========================================================================

  sps_ptp_clock u_clock (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cfg_i              (clock_cfg),
    .sw_cmd_valid_i     (clock_cmd_valid),
    .sw_cmd_i           (clock_cmd),
    .servo_step_valid_i (servo_step_valid),
    .servo_step_i       (servo_step),
    .servo_freq_valid_i (servo_freq_valid),
    .servo_freq_i       (servo_freq),
    .perout_cfg_i       (perout_cfg),
    .perout_arm_i       (perout_arm),
    .perout_disarm_i    (perout_disarm),
    .perout_armed_o     (perout_armed),
    .ext_cfg_i          (ext_cfg),
    .ext_event_i        (ext_event),
    .ext_record_valid_o (ext_record_valid),
    .ext_record_o       (ext_record),
    .time_o             (time_now),
    .time_next_o        (time_next),
    .sys_time_o         (sys_time),
    .freq_o             (freq),
    .snapshot_valid_o   (snapshot_valid),
    .snapshot_tod_o     (snapshot_tod),
    .snapshot_sys_o     (snapshot_sys),
    .pps_o              (pps_o),
    .perout_o           (perout_o),
    .step_o             (ptp_step_o),
    .events_o           (clock_events)
  );

  assign ptp_time_o = {time_now.tod.sec, time_now.tod.ns};
  assign sys_time_o = sys_time[SYS_W-1:SYS_W-SYS_OUT_W];

  // The clock holds a snapshot until the next one, and it is in place by
  // the first read that can follow the SNAPSHOT command, so the registers
  // read it without a strobe.
  logic unused_clock_outputs;

  assign unused_clock_outputs = ^{snapshot_valid, sys_time[SYS_W-SYS_OUT_W-1:0]};

  // ===========================================================================
  // Ports
  // ===========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    sps_ptp_rx_port u_rx_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (port_cfg[port]),
      .index_i          (PORT_W'(port)),
      .time_next_i      (time_next),
      .rx_axis_tdata_i  (rx_axis_tdata_i[port]),
      .rx_axis_tkeep_i  (rx_axis_tkeep_i[port]),
      .rx_axis_tlast_i  (rx_axis_tlast_i[port]),
      .rx_axis_tuser_i  (rx_axis_tuser_i[port]),
      .rx_axis_tvalid_i (rx_axis_tvalid_i[port]),
      .record_valid_o   (rx_record_valid[port]),
      .record_o         (rx_record[port]),
      .msg_valid_o      (rx_msg_valid[port]),
      .msg_o            (rx_msg[port]),
      .event_o          (rx_event[port]),
      .general_o        (rx_general[port]),
      .ignore_o         (rx_ignore[port])
    );

    sps_ptp_tx_port u_tx_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (port_cfg[port]),
      .index_i             (PORT_W'(port)),
      .time_next_i         (time_next),
      .s_axis_tdata_i      (tx_in_axis_tdata_i[port]),
      .s_axis_tkeep_i      (tx_in_axis_tkeep_i[port]),
      .s_axis_tlast_i      (tx_in_axis_tlast_i[port]),
      .s_axis_tuser_i      (tx_in_axis_tuser_i[port]),
      .s_axis_tvalid_i     (tx_in_axis_tvalid_i[port]),
      .s_axis_tready_o     (tx_in_ready[port]),
      .m_axis_tdata_o      (tx_out_axis_tdata_o[port]),
      .m_axis_tkeep_o      (tx_out_axis_tkeep_o[port]),
      .m_axis_tlast_o      (tx_out_axis_tlast_o[port]),
      .m_axis_tuser_o      (tx_out_axis_tuser_o[port]),
      .m_axis_tvalid_o     (tx_out_valid[port]),
      .m_axis_tready_i     (tx_out_axis_tready_i[port]),
      .record_valid_o      (tx_record_valid[port]),
      .record_o            (tx_record[port]),
      .msg_valid_o         (tx_msg_valid[port]),
      .msg_o               (tx_msg[port]),
      .event_o             (tx_event[port]),
      .one_step_o          (tx_one_step[port]),
      .one_step_ethernet_o (tx_one_step_ethernet[port]),
      .reset_drop_o        (tx_reset_drop[port])
    );
  end

  // Neither side of a transmit path takes a transfer while reset is asserted
  assign tx_in_axis_tready_o  = rst_n ? tx_in_ready : '0;
  assign tx_out_axis_tvalid_o = rst_n ? tx_out_valid : '0;

  // ===========================================================================
  // Records
  // ===========================================================================

  assign record_valid = {ext_record_valid, tx_record_valid, rx_record_valid};
  assign record       = {ext_record, tx_record, rx_record};

  sps_ptp_records #(
    .SOURCES (SOURCES)
  ) u_records (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .in_valid_i   (record_valid),
    .in_record_i  (record),
    .head_valid_o (head_valid),
    .head_o       (head),
    .pop_i        (pop),
    .count_o      (record_count),
    .drop_o       (record_drop)
  );

  // ===========================================================================
  // Slave port selection
  // ===========================================================================

  // The matcher's configuration and clear pass the same register as the
  // messages, so a change of slave port clears the matcher exactly between
  // the last message of the old port and the first of the new one.
  logic               slave_rx_valid_q;
  ptp_msg_t           slave_rx_msg_q;
  logic               slave_tx_valid_q;
  ptp_msg_t           slave_tx_msg_q;
  ptp_match_cfg_t     match_cfg_q;
  logic               match_clear_q;
  logic               slave_known;
  logic [SLAVE_W-1:0] slave;

  // The registers refuse a slave port beyond PORTS
  assign slave_known = 32'(match_cfg.slave_port) < PORTS;
  assign slave       = SLAVE_W'(match_cfg.slave_port);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slave_rx_valid_q <= 1'b0;
      slave_tx_valid_q <= 1'b0;
      match_cfg_q      <= '0;
      match_clear_q    <= 1'b0;
    end else begin
      slave_rx_valid_q <= slave_known && rx_msg_valid[slave];
      slave_tx_valid_q <= slave_known && tx_msg_valid[slave];
      match_cfg_q      <= match_cfg;
      match_clear_q    <= match_clear;
    end
  end

  // Message data needs no reset
  always_ff @(posedge clk_i) begin
    slave_rx_msg_q <= rx_msg[slave];
    slave_tx_msg_q <= tx_msg[slave];
  end

  // ===========================================================================
  // Matcher and servo
  // ===========================================================================

  sps_ptp_match u_match (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cfg_i          (match_cfg_q),
    .clear_i        (match_clear_q),
    .epoch_i        (time_now.epoch),
    .rx_valid_i     (slave_rx_valid_q),
    .rx_msg_i       (slave_rx_msg_q),
    .tx_valid_i     (slave_tx_valid_q),
    .tx_msg_i       (slave_tx_msg_q),
    .sample_valid_o (sample_valid),
    .sample_o       (sample),
    .events_o       (match_events)
  );

  sps_ptp_servo u_servo (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (servo_cfg),
    .clear_i         (match_clear_q),
    .epoch_i         (time_now.epoch),
    .sys_time_i      (sys_time_o),
    .freq_i          (freq),
    .sample_valid_i  (sample_valid),
    .sample_i        (sample),
    .step_valid_o    (servo_step_valid),
    .step_o          (servo_step),
    .freq_valid_o    (servo_freq_valid),
    .freq_o          (servo_freq),
    .state_o         (servo_state),
    .filter_loaded_o (filter_loaded),
    .offset_o        (servo_offset),
    .delay_o         (servo_delay),
    .integral_o      (servo_integral),
    .freq_word_o     (servo_freq_word),
    .events_o        (servo_events)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  `SPS_ARM_IN_RESET(armed_q)

  `SPS_ASSERT(a_ptp_top_tx_in_reset, !rst_n |-> tx_in_axis_tready_o == '0, clk_i, armed_q)
  `SPS_ASSERT(a_ptp_top_tx_out_reset, !rst_n |-> tx_out_axis_tvalid_o == '0, clk_i, armed_q)
  `SPS_ASSERT(a_ptp_top_axil_reset, !rst_n |-> !s_axil_awready_o && !s_axil_wready_o
                                               && !s_axil_arready_o, clk_i, armed_q)
  `SPS_ASSERT(a_ptp_top_slave_port, 32'(match_cfg.slave_port) < PORTS, clk_i, rst_n)
  `SPS_ASSERT_KNOWN(a_ptp_top_known, {pps_o, perout_o, ptp_step_o, irq_o}, clk_i, rst_n)

  // verilog_format: on

endmodule
