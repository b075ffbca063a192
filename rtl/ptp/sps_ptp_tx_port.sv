// =============================================================================
// sps_ptp_tx_port.sv : inline transmit path, timestamps and one-step Sync
// =============================================================================

module sps_ptp_tx_port
  import sps_ptp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ptp_port_cfg_t              cfg_i,
    input logic          [PORT_W-1:0] index_i,
    input ptp_time_t                  time_next_i,

    // From the port logic
    input  logic [DATA_W-1:0] s_axis_tdata_i,
    input  logic [KEEP_W-1:0] s_axis_tkeep_i,
    input  logic              s_axis_tlast_i,
    input  logic              s_axis_tuser_i,
    input  logic              s_axis_tvalid_i,
    output logic              s_axis_tready_o,

    // To the MAC
    output logic [DATA_W-1:0] m_axis_tdata_o,
    output logic [KEEP_W-1:0] m_axis_tkeep_o,
    output logic              m_axis_tlast_o,
    output logic              m_axis_tuser_o,
    output logic              m_axis_tvalid_o,
    input  logic              m_axis_tready_i,

    // Event records
    output logic        record_valid_o,
    output ptp_record_t record_o,

    // Delay_Req to the matcher
    output logic     msg_valid_o,
    output ptp_msg_t msg_o,

    // Counter events
    output logic event_o,
    output logic one_step_o,
    output logic one_step_ethernet_o,
    output logic reset_drop_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Frame layout
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned L2_BYTES     = 14;
  localparam int unsigned VLAN_BYTES   = 4;
  localparam int unsigned IP_BYTES     = 20;
  localparam int unsigned UDP_BYTES    = 8;
  localparam int unsigned PTP_OFFSET   = L2_BYTES + IP_BYTES + UDP_BYTES;
  localparam int unsigned HEADER_BYTES = 34;
  localparam int unsigned CSUM_OFFSET  = L2_BYTES + IP_BYTES + 6;
  localparam int unsigned CSUM_BYTES   = 2;
  localparam int unsigned STAMP_BYTES  = 10;
  localparam int unsigned SEC_BYTES    = SEC_W / 8;

  // originTimestamp at bytes 76 to 85 of the frame, in the second beat
  localparam int unsigned ORIGIN_OFFSET = PTP_OFFSET + HEADER_BYTES - BEAT_BYTES;

  localparam logic [7:0] IP_VERSION_IHL = 8'h45;
  localparam logic [7:0] PROTO_UDP      = 8'd17;

  localparam int unsigned PAYLOAD_W  = 1 + KEEP_W + DATA_W;
  localparam logic [PAYLOAD_W-1:0] ABORT_PAYLOAD = {1'b1, KEEP_W'(1), DATA_W'(0)};

  // Marks carried with the first beat to the parser
  localparam int unsigned MARK_W        = 2;
  localparam int unsigned MARK_INSERTED = 0;
  localparam int unsigned MARK_ONE_STEP = 1;
  // verilog_format: on

  // Configuration in force for a frame, taken when its first beat leaves the
  // middle stage
  typedef struct packed {
    logic tx_enable;
    logic ethernet;
    logic udp_ipv4;
    logic one_step;
  } frame_cfg_t;

  // ===========================================================================
  // Egress time
  // ===========================================================================

  ptp_ts_t               egress_stamp;
  logic    [EPOCH_W-1:0] egress_epoch;

  sps_ptp_stamp u_stamp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_next_i (time_next_i),
      .correction_i(cfg_i.tx_correction),
      .stamp_o     (egress_stamp),
      .epoch_o     (egress_epoch)
  );

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================

  logic [PAYLOAD_W-1:0] in_payload;
  logic [PAYLOAD_W-1:0] out_payload;
  logic [PAYLOAD_W-1:0] mid_payload;
  logic                 out_valid;
  logic                 out_last;
  logic                 mid_last;
  logic                 load;
  logic                 drop_done;

  assign in_payload = {s_axis_tuser_i, s_axis_tkeep_i, s_axis_tdata_i};

  sps_ptp_tx_pipe #(
      .PAYLOAD_W    (PAYLOAD_W),
      .ABORT_PAYLOAD(ABORT_PAYLOAD)
  ) u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_valid_i    (s_axis_tvalid_i),
      .s_ready_o    (s_axis_tready_o),
      .s_last_i     (s_axis_tlast_i),
      .s_payload_i  (in_payload),
      .m_valid_o    (out_valid),
      .m_ready_i    (m_axis_tready_i),
      .m_last_o     (out_last),
      .m_payload_o  (out_payload),
      .mid_last_o   (mid_last),
      .mid_payload_o(mid_payload),
      .load_o       (load),
      .drop_done_o  (drop_done)
  );

  // ===========================================================================
  // One-step decision on the first beat in the middle stage
  // ===========================================================================

  logic       [DATA_W-1:0] mid_data;
  logic       [KEEP_W-1:0] mid_keep;
  logic       [       7:0] mid_byte     [    BEAT_BYTES];
  logic                    mid_vlan;
  logic       [       7:0] head         [PTP_OFFSET + 8];
  logic       [      15:0] ethertype;
  logic       [      13:0] fragment;
  logic       [      15:0] udp_port;
  logic                    udp_sync;
  logic                    one_step_now;
  frame_cfg_t              cfg_now;

  assign mid_data = mid_payload[DATA_W-1:0];
  assign mid_keep = mid_payload[DATA_W+:KEEP_W];

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      mid_byte[lane] = mid_keep[lane] ? mid_data[8*lane+:8] : 8'h00;
    end
  end

  assign mid_vlan = ({mid_byte[12], mid_byte[13]} == ETHERTYPE_VLAN);

  // Bytes from the EtherType on, with the tag removed
  always_comb begin
    for (int index = 0; index < PTP_OFFSET + 8; index++) begin
      if (index < L2_BYTES - 2) begin
        head[index] = mid_byte[index];
      end else begin
        head[index] = mid_vlan ? mid_byte[index+VLAN_BYTES] : mid_byte[index];
      end
    end
  end

  assign ethertype = {head[12], head[13]};
  assign fragment = {head[L2_BYTES+6][5:0], head[L2_BYTES+7]};
  assign udp_port = {head[L2_BYTES+IP_BYTES+2], head[L2_BYTES+IP_BYTES+3]};

  // The same rules as the parser's, without the header checksum
  assign udp_sync = (ethertype == ETHERTYPE_IPV4) && (head[L2_BYTES] == IP_VERSION_IHL)
                 && !fragment[13] && (fragment[12:0] == '0)
                 && (head[L2_BYTES+9] == PROTO_UDP)
                 && ((udp_port == UDP_PORT_EVENT) || (udp_port == UDP_PORT_GENERAL))
                 && (head[PTP_OFFSET][3:0] == MSG_SYNC)
                 && (head[PTP_OFFSET+1][3:0] == PTP_VERSION)
                 && !head[PTP_OFFSET+6][1];

  assign cfg_now = '{
          tx_enable: cfg_i.tx_enable,
          ethernet: cfg_i.ethernet,
          udp_ipv4: cfg_i.udp_ipv4,
          one_step: cfg_i.one_step
      };

  assign one_step_now = udp_sync && cfg_now.tx_enable && cfg_now.udp_ipv4 && cfg_now.one_step;

  // ===========================================================================
  // Frame state along the output register
  // ===========================================================================

  logic       next_first_q;
  logic       next_second_q;
  logic       frame_one_step_q;
  logic       frame_vlan_q;
  logic       out_first_q;
  logic       out_zero_sum_q;
  logic       out_insert_q;
  logic       out_vlan_q;
  frame_cfg_t out_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_first_q     <= 1'b1;
      next_second_q    <= 1'b0;
      frame_one_step_q <= 1'b0;
      frame_vlan_q     <= 1'b0;
      out_first_q      <= 1'b0;
      out_zero_sum_q   <= 1'b0;
      out_insert_q     <= 1'b0;
      out_vlan_q       <= 1'b0;
      out_cfg_q        <= '0;
    end else if (load) begin
      next_first_q   <= mid_last;
      next_second_q  <= next_first_q && !mid_last;
      out_first_q    <= next_first_q;
      out_zero_sum_q <= next_first_q && one_step_now;
      out_insert_q   <= next_second_q && frame_one_step_q;
      out_vlan_q     <= next_first_q ? mid_vlan : frame_vlan_q;
      if (next_first_q) begin
        frame_one_step_q <= one_step_now;
        frame_vlan_q     <= mid_vlan;
        out_cfg_q        <= cfg_now;
      end
    end
  end

  // ===========================================================================
  // Insertion at the output
  // ===========================================================================

  // The egress time is latched when the first beat leaves, which is at or
  // before the load of the second beat into the output register, so the
  // inserted bytes hold while that beat waits.
  logic              first_out;
  logic [ SEC_W-1:0] insert_sec_q;
  logic [      31:0] insert_ns_q;
  logic [       7:0] stamp_byte   [STAMP_BYTES];
  logic [       7:0] out_byte     [ BEAT_BYTES];
  logic [DATA_W-1:0] out_data;

  assign first_out = out_valid && m_axis_tready_i && out_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_sec_q <= '0;
      insert_ns_q  <= '0;
    end else if (first_out) begin
      insert_sec_q <= egress_stamp.sec;
      insert_ns_q  <= 32'(egress_stamp.ns);
    end
  end

  always_comb begin
    for (int index = 0; index < SEC_BYTES; index++) begin
      stamp_byte[index] = insert_sec_q[8*(SEC_BYTES-1-index)+:8];
    end
    for (int index = 0; index < STAMP_BYTES - SEC_BYTES; index++) begin
      stamp_byte[SEC_BYTES+index] = insert_ns_q[8*(STAMP_BYTES-SEC_BYTES-1-index)+:8];
    end
  end

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      out_byte[lane] = out_payload[8*lane+:8];
    end
    for (int index = 0; index < CSUM_BYTES; index++) begin
      if (out_zero_sum_q && !out_vlan_q) begin
        out_byte[CSUM_OFFSET+index] = 8'h00;
      end
      if (out_zero_sum_q && out_vlan_q) begin
        out_byte[CSUM_OFFSET+VLAN_BYTES+index] = 8'h00;
      end
    end
    for (int index = 0; index < STAMP_BYTES; index++) begin
      if (out_insert_q && !out_vlan_q) begin
        out_byte[ORIGIN_OFFSET+index] = stamp_byte[index];
      end
      if (out_insert_q && out_vlan_q) begin
        out_byte[ORIGIN_OFFSET+VLAN_BYTES+index] = stamp_byte[index];
      end
    end
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      out_data[8*lane+:8] = out_byte[lane];
    end
  end

  assign m_axis_tdata_o  = out_data;
  assign m_axis_tkeep_o  = out_payload[DATA_W+:KEEP_W];
  assign m_axis_tuser_o  = out_payload[PAYLOAD_W-1];
  assign m_axis_tlast_o  = out_last;
  assign m_axis_tvalid_o = out_valid;

  // ===========================================================================
  // Parser on the output transfers
  // ===========================================================================

  logic                        tap_valid;
  logic                        accept;
  logic                        ethernet;
  ptp_rx_ignore_t              ignore;
  logic           [MARK_W-1:0] mark;
  ptp_msg_t                    msg;
  logic           [MARK_W-1:0] mark_now;

  assign tap_valid               = out_valid && m_axis_tready_i;
  assign mark_now[MARK_INSERTED] = out_zero_sum_q;
  assign mark_now[MARK_ONE_STEP] = out_cfg_q.one_step;

  sps_ptp_parse #(
      .CHECK_LENGTH    (1'b0),
      .CHECK_HEADER_SUM(1'b0),
      .SKIP_FIRST_FRAME(1'b0),
      .MARK_W          (MARK_W)
  ) u_parse (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (tap_valid),
      .data_i    (out_data),
      .keep_i    (m_axis_tkeep_o),
      .last_i    (out_last),
      .user_i    (m_axis_tuser_o),
      .stamp_i   (egress_stamp),
      .epoch_i   (egress_epoch),
      .enable_i  (out_cfg_q.tx_enable),
      .ethernet_i(out_cfg_q.ethernet),
      .udp_ipv4_i(out_cfg_q.udp_ipv4),
      .mark_i    (mark_now),
      .accept_o  (accept),
      .ethernet_o(ethernet),
      .ignore_o  (ignore),
      .mark_o    (mark),
      .msg_o     (msg)
  );

  // ===========================================================================
  // Records, Delay_Req and counter events
  // ===========================================================================

  logic event_msg;
  logic sync_one_step;

  assign event_msg = accept && (msg.msg_type[3:2] == 2'b00);
  assign sync_one_step = (msg.msg_type == MSG_SYNC) && !msg.two_step && mark[MARK_ONE_STEP];

  assign record_valid_o = event_msg && !mark[MARK_INSERTED];
  assign record_o = '{
          source: SRC_TX,
          index: index_i,
          msg_type: msg.msg_type,
          domain: msg.domain,
          seq_id: msg.seq_id,
          source_port: msg.source_port,
          stamp: msg.stamp
      };

  assign msg_valid_o = accept && (msg.msg_type == MSG_DELAY_REQ);
  assign msg_o = msg;

  assign event_o = event_msg;
  assign one_step_o = accept && mark[MARK_INSERTED];
  assign one_step_ethernet_o = accept && ethernet && sync_one_step;
  assign reset_drop_o = drop_done;

  logic unused_ignore;

  assign unused_ignore = ^{ignore, mid_payload[PAYLOAD_W-1], cfg_i.rx_enable, cfg_i.rx_correction};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef SPS_ASSERTIONS_ON
  // Input ready is the output ready of the cycle before, from the second
  // cycle after reset
  logic sva_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_armed_q <= 1'b0;
    end else begin
      sva_armed_q <= 1'b1;
    end
  end

  `SPS_ASSERT(a_ready_follows, sva_armed_q |-> (s_axis_tready_o == $past(m_axis_tready_i)))

  // Neither side transfers while reset is asserted
  `SPS_ARM_IN_RESET(sva_in_reset)

  a_quiet_in_reset :
  assert property (@(posedge clk_i) (sva_in_reset && !rst_ni)
                   |-> (!s_axis_tready_o && !m_axis_tvalid_o))
  else $error("assertion a_quiet_in_reset failed");
`endif

  `SPS_ASSERT_HANDSHAKE(a_out, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tkeep_o,
                                                                  m_axis_tlast_o, m_axis_tuser_o})
  `SPS_ASSERT(
      a_inserted_is_sync,
      (accept && mark[MARK_INSERTED]) |-> (!ethernet && (msg.msg_type == MSG_SYNC) && !msg.two_step))
  `SPS_ASSERT(a_insert_after_first, out_insert_q |-> !out_first_q)
  `SPS_ASSERT_KNOWN(a_record_known, record_valid_o)
  `SPS_ASSERT_KNOWN(a_msg_known, msg_valid_o)

  `SPS_COVER(c_insert_stalled, out_valid && out_insert_q && !m_axis_tready_i)
  `SPS_COVER(c_second_with_first, first_out && load && next_second_q)

endmodule
