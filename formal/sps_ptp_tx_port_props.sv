// =============================================================================
// sps_ptp_tx_port_props.sv : formal harness of the transmit path outputs
// =============================================================================

module sps_ptp_tx_port_props
  import sps_ptp_pkg::*;
(
    input logic                 clk_i,
    input ptp_port_cfg_t        cfg_i,
    input ptp_time_t            time_next_i,
    input logic    [DATA_W-1:0] s_axis_tdata_i,
    input logic    [KEEP_W-1:0] s_axis_tkeep_i,
    input logic                 s_axis_tlast_i,
    input logic                 s_axis_tuser_i,
    input logic                 s_axis_tvalid_i,
    input logic                 m_axis_tready_i
);

  // ===========================================================================
  // Transmit path under test
  // ===========================================================================

  logic                           rst_ni;
  logic                           s_axis_tready;
  logic              [DATA_W-1:0] m_axis_tdata;
  logic              [KEEP_W-1:0] m_axis_tkeep;
  logic                           m_axis_tlast;
  logic                           m_axis_tuser;
  logic                           m_axis_tvalid;
  logic                           record_valid;
  ptp_record_t                    record;
  logic                           msg_valid;
  ptp_msg_t                       msg;
  logic                           event_count;
  logic                           one_step;
  logic                           one_step_ethernet;
  logic                           reset_drop;

  sps_ptp_tx_port u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .index_i            ('0),
      .time_next_i        (time_next_i),
      .s_axis_tdata_i     (s_axis_tdata_i),
      .s_axis_tkeep_i     (s_axis_tkeep_i),
      .s_axis_tlast_i     (s_axis_tlast_i),
      .s_axis_tuser_i     (s_axis_tuser_i),
      .s_axis_tvalid_i    (s_axis_tvalid_i),
      .s_axis_tready_o    (s_axis_tready),
      .m_axis_tdata_o     (m_axis_tdata),
      .m_axis_tkeep_o     (m_axis_tkeep),
      .m_axis_tlast_o     (m_axis_tlast),
      .m_axis_tuser_o     (m_axis_tuser),
      .m_axis_tvalid_o    (m_axis_tvalid),
      .m_axis_tready_i    (m_axis_tready_i),
      .record_valid_o     (record_valid),
      .record_o           (record),
      .msg_valid_o        (msg_valid),
      .msg_o              (msg),
      .event_o            (event_count),
      .one_step_o         (one_step),
      .one_step_ethernet_o(one_step_ethernet),
      .reset_drop_o       (reset_drop)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_ni = !first_q;

  // ===========================================================================
  // History
  // ===========================================================================

  logic              armed_q;
  logic              ready_before_q;
  logic              hold_q;
  logic [DATA_W-1:0] held_data_q;
  logic [KEEP_W-1:0] held_keep_q;
  logic              held_last_q;
  logic              held_user_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q        <= 1'b0;
      ready_before_q <= 1'b0;
      hold_q         <= 1'b0;
      held_data_q    <= '0;
      held_keep_q    <= '0;
      held_last_q    <= 1'b0;
      held_user_q    <= 1'b0;
    end else begin
      armed_q        <= 1'b1;
      ready_before_q <= m_axis_tready_i;
      hold_q         <= m_axis_tvalid && !m_axis_tready_i;
      held_data_q    <= m_axis_tdata;
      held_keep_q    <= m_axis_tkeep;
      held_last_q    <= m_axis_tlast;
      held_user_q    <= m_axis_tuser;
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every output field, the inserted bytes included, held while the beat
  // waits for tready
  a_port_stable : assert property (@(posedge clk_i)
    !rst_ni || !hold_q
    || (m_axis_tvalid && (m_axis_tdata == held_data_q) && (m_axis_tkeep == held_keep_q)
        && (m_axis_tlast == held_last_q) && (m_axis_tuser == held_user_q)));

  // Input ready follows output ready by one cycle, and both sides are quiet
  // in reset
  a_port_ready : assert property (@(posedge clk_i)
    !rst_ni || !armed_q || (s_axis_tready == ready_before_q));
  a_port_reset_quiet : assert property (@(posedge clk_i)
    rst_ni || (!s_axis_tready && !m_axis_tvalid));

  // verilog_format: on

  logic unused_outputs;

  assign unused_outputs = ^{record_valid, record, msg_valid, msg, event_count, one_step,
                            one_step_ethernet, reset_drop};

endmodule
