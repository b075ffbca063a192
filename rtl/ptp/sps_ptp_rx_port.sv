// =============================================================================
// sps_ptp_rx_port.sv : receive tap parser and timestamps
// =============================================================================

module sps_ptp_rx_port
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ptp_port_cfg_t              cfg_i,
    input logic          [PORT_W-1:0] index_i,
    input ptp_time_t                  time_next_i,

    // Receive tap
    input logic [DATA_W-1:0] rx_axis_tdata_i,
    input logic [KEEP_W-1:0] rx_axis_tkeep_i,
    input logic              rx_axis_tlast_i,
    input logic              rx_axis_tuser_i,
    input logic              rx_axis_tvalid_i,

    // Event records
    output logic        record_valid_o,
    output ptp_record_t record_o,

    // Sync, Follow_Up and Delay_Resp to the matcher
    output logic     msg_valid_o,
    output ptp_msg_t msg_o,

    // Counter events
    output logic           event_o,
    output logic           general_o,
    output ptp_rx_ignore_t ignore_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Ingress time
  // ===========================================================================

  ptp_ts_t               ingress_stamp;
  logic    [EPOCH_W-1:0] ingress_epoch;

  sps_ptp_stamp u_stamp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_next_i (time_next_i),
      .correction_i(cfg_i.rx_correction),
      .stamp_o     (ingress_stamp),
      .epoch_o     (ingress_epoch)
  );

  // ===========================================================================
  // Parser
  // ===========================================================================

  logic           accept;
  logic           ethernet;
  ptp_rx_ignore_t ignore;
  logic           mark;
  ptp_msg_t       msg;

  sps_ptp_parse #(
      .CHECK_LENGTH    (1'b1),
      .CHECK_HEADER_SUM(1'b1),
      .SKIP_FIRST_FRAME(1'b1),
      .MARK_W          (1)
  ) u_parse (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (rx_axis_tvalid_i),
      .data_i    (rx_axis_tdata_i),
      .keep_i    (rx_axis_tkeep_i),
      .last_i    (rx_axis_tlast_i),
      .user_i    (rx_axis_tuser_i),
      .stamp_i   (ingress_stamp),
      .epoch_i   (ingress_epoch),
      .enable_i  (cfg_i.rx_enable),
      .ethernet_i(cfg_i.ethernet),
      .udp_ipv4_i(cfg_i.udp_ipv4),
      .mark_i    (1'b0),
      .accept_o  (accept),
      .ethernet_o(ethernet),
      .ignore_o  (ignore),
      .mark_o    (mark),
      .msg_o     (msg)
  );

  // ===========================================================================
  // Records, messages and counter events
  // ===========================================================================

  logic event_msg;

  assign event_msg = accept && (msg.msg_type[3:2] == 2'b00);

  assign record_valid_o = event_msg;
  assign record_o = '{
          source: SRC_RX,
          index: index_i,
          msg_type: msg.msg_type,
          domain: msg.domain,
          seq_id: msg.seq_id,
          source_port: msg.source_port,
          stamp: msg.stamp
      };

  assign msg_valid_o = accept && ((msg.msg_type == MSG_SYNC) || (msg.msg_type == MSG_FOLLOW_UP)
                               || (msg.msg_type == MSG_DELAY_RESP));
  assign msg_o = msg;

  assign event_o = event_msg;
  assign general_o = accept && !event_msg;
  assign ignore_o = ignore;

  logic unused_inputs;

  assign unused_inputs = ^{ethernet, mark, cfg_i.tx_enable, cfg_i.one_step, cfg_i.tx_correction};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_one_count, $onehot0({event_o, general_o, ignore_o}))
  `SPS_ASSERT(a_record_is_event, record_valid_o |-> (msg_o.msg_type < 4'd4))
  `SPS_ASSERT_KNOWN(a_record_known, record_valid_o)
  `SPS_ASSERT_KNOWN(a_msg_known, msg_valid_o)

endmodule
