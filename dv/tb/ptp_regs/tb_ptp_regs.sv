// =============================================================================
// tb_ptp_regs.sv : PTP registers and record queues under test
// =============================================================================

module tb_ptp_regs
  import sps_ptp_pkg::*;
#(
  parameter  int unsigned PORTS   = 4,
  localparam int unsigned SOURCES = 2 * PORTS + EXT_INPUTS,
  localparam int unsigned COUNT_W = $clog2(RECORD_QUEUE_DEPTH + 1)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // AXI4-Lite, named for the bus driver
  input  logic [AXIL_ADDR_W-1:0]                s_axil_awaddr,
  input  logic [2:0]                            s_axil_awprot,
  input  logic                                  s_axil_awvalid,
  output logic                                  s_axil_awready,
  input  logic [AXIL_DATA_W-1:0]                s_axil_wdata,
  input  logic [3:0]                            s_axil_wstrb,
  input  logic                                  s_axil_wvalid,
  output logic                                  s_axil_wready,
  output logic [1:0]                            s_axil_bresp,
  output logic                                  s_axil_bvalid,
  input  logic                                  s_axil_bready,
  input  logic [AXIL_ADDR_W-1:0]                s_axil_araddr,
  input  logic [2:0]                            s_axil_arprot,
  input  logic                                  s_axil_arvalid,
  output logic                                  s_axil_arready,
  output logic [AXIL_DATA_W-1:0]                s_axil_rdata,
  output logic [1:0]                            s_axil_rresp,
  output logic                                  s_axil_rvalid,
  input  logic                                  s_axil_rready,

  // Configuration and commands
  output logic [PORTS*$bits(ptp_port_cfg_t)-1:0] port_cfg_o,
  output logic [$bits(ptp_clock_cfg_t)-1:0]     clock_cfg_o,
  output logic [$bits(ptp_perout_cfg_t)-1:0]    perout_cfg_o,
  output logic [$bits(ptp_ext_cfg_t)-1:0]       ext_cfg_o,
  output logic [$bits(ptp_match_cfg_t)-1:0]     match_cfg_o,
  output logic [$bits(ptp_servo_cfg_t)-1:0]     servo_cfg_o,
  output logic                                  match_clear_o,
  output logic                                  clock_cmd_valid_o,
  output logic [$bits(ptp_clock_cmd_t)-1:0]     clock_cmd_o,
  output logic                                  perout_arm_o,
  output logic                                  perout_disarm_o,

  // Clock and servo status
  input  logic                                  perout_armed_i,
  input  logic [EPOCH_W-1:0]                    epoch_i,
  input  logic [$bits(ptp_tod_t)-1:0]           snapshot_tod_i,
  input  logic [SYS_W-1:0]                      snapshot_sys_i,
  input  logic [2:0]                            servo_state_i,
  input  logic                                  filter_loaded_i,
  input  logic [CF_W-1:0]                       offset_i,
  input  logic [CF_W-1:0]                       delay_i,
  input  logic [FREQ_W-1:0]                     integral_i,
  input  logic [FREQ_W-1:0]                     servo_freq_i,

  // Record sources
  input  logic [SOURCES-1:0]                    in_valid_i,
  input  logic [SOURCES*RECORD_W-1:0]           in_record_i,

  // Counted events
  input  logic [PORTS-1:0]                      rx_event_i,
  input  logic [PORTS-1:0]                      rx_general_i,
  input  logic [PORTS*$bits(ptp_rx_ignore_t)-1:0] rx_ignore_i,
  input  logic [PORTS-1:0]                      tx_event_i,
  input  logic [PORTS-1:0]                      tx_one_step_i,
  input  logic [PORTS-1:0]                      tx_one_step_ethernet_i,
  input  logic [PORTS-1:0]                      tx_reset_drop_i,
  input  logic [$bits(ptp_match_events_t)-1:0]  match_events_i,
  input  logic [$bits(ptp_servo_events_t)-1:0]  servo_events_i,
  input  logic [$bits(ptp_clock_events_t)-1:0]  clock_events_i,
  input  logic [EXT_INPUTS-1:0]                 ext_event_i,

  // Observation
  output logic                                  head_valid_o,
  output logic                                  pop_o,
  output logic [COUNT_W-1:0]                    record_count_o,
  output logic [SOURCES-1:0]                    record_drop_o,
  output logic                                  irq_o
);

  ptp_port_cfg_t [PORTS-1:0] port_cfg;
  ptp_clock_cfg_t            clock_cfg;
  ptp_perout_cfg_t           perout_cfg;
  ptp_ext_cfg_t              ext_cfg;
  ptp_match_cfg_t            match_cfg;
  ptp_servo_cfg_t            servo_cfg;
  ptp_clock_cmd_t            clock_cmd;
  ptp_record_t               head;

  assign port_cfg_o   = port_cfg;
  assign clock_cfg_o  = clock_cfg;
  assign perout_cfg_o = perout_cfg;
  assign ext_cfg_o    = ext_cfg;
  assign match_cfg_o  = match_cfg;
  assign servo_cfg_o  = servo_cfg;
  assign clock_cmd_o  = clock_cmd;

  sps_ptp_records #(
    .SOURCES (SOURCES)
  ) u_records (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (in_valid_i),
    .in_record_i  (in_record_i),
    .head_valid_o (head_valid_o),
    .head_o       (head),
    .pop_i        (pop_o),
    .count_o      (record_count_o),
    .drop_o       (record_drop_o)
  );

  sps_ptp_regs #(
    .PORTS (PORTS)
  ) u_regs (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .s_axil_awaddr_i        (s_axil_awaddr),
    .s_axil_awprot_i        (s_axil_awprot),
    .s_axil_awvalid_i       (s_axil_awvalid),
    .s_axil_awready_o       (s_axil_awready),
    .s_axil_wdata_i         (s_axil_wdata),
    .s_axil_wstrb_i         (s_axil_wstrb),
    .s_axil_wvalid_i        (s_axil_wvalid),
    .s_axil_wready_o        (s_axil_wready),
    .s_axil_bresp_o         (s_axil_bresp),
    .s_axil_bvalid_o        (s_axil_bvalid),
    .s_axil_bready_i        (s_axil_bready),
    .s_axil_araddr_i        (s_axil_araddr),
    .s_axil_arprot_i        (s_axil_arprot),
    .s_axil_arvalid_i       (s_axil_arvalid),
    .s_axil_arready_o       (s_axil_arready),
    .s_axil_rdata_o         (s_axil_rdata),
    .s_axil_rresp_o         (s_axil_rresp),
    .s_axil_rvalid_o        (s_axil_rvalid),
    .s_axil_rready_i        (s_axil_rready),
    .port_cfg_o             (port_cfg),
    .clock_cfg_o            (clock_cfg),
    .perout_cfg_o           (perout_cfg),
    .ext_cfg_o              (ext_cfg),
    .match_cfg_o            (match_cfg),
    .servo_cfg_o            (servo_cfg),
    .match_clear_o          (match_clear_o),
    .clock_cmd_valid_o      (clock_cmd_valid_o),
    .clock_cmd_o            (clock_cmd),
    .perout_arm_o           (perout_arm_o),
    .perout_disarm_o        (perout_disarm_o),
    .perout_armed_i         (perout_armed_i),
    .epoch_i                (epoch_i),
    .snapshot_tod_i         (snapshot_tod_i),
    .snapshot_sys_i         (snapshot_sys_i),
    .servo_state_i          (ptp_servo_state_e'(servo_state_i)),
    .filter_loaded_i        (filter_loaded_i),
    .offset_i               (offset_i),
    .delay_i                (delay_i),
    .integral_i             (integral_i),
    .servo_freq_i           (servo_freq_i),
    .head_valid_i           (head_valid_o),
    .head_i                 (head),
    .pop_o                  (pop_o),
    .record_count_i         (record_count_o),
    .record_drop_i          (record_drop_o),
    .rx_event_i             (rx_event_i),
    .rx_general_i           (rx_general_i),
    .rx_ignore_i            (rx_ignore_i),
    .tx_event_i             (tx_event_i),
    .tx_one_step_i          (tx_one_step_i),
    .tx_one_step_ethernet_i (tx_one_step_ethernet_i),
    .tx_reset_drop_i        (tx_reset_drop_i),
    .match_events_i         (match_events_i),
    .servo_events_i         (servo_events_i),
    .clock_events_i         (clock_events_i),
    .ext_event_i            (ext_event_i),
    .irq_o                  (irq_o)
  );

endmodule
