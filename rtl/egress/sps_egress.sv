// =============================================================================
// sps_egress.sv : packet reader, header editor and launch
// =============================================================================

module sps_egress
  import sps_pkg::*;
  import sps_egress_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [TIME_W-1:0]     now_i,
  input  global_cfg_t           cfg_i,

  // Parameter writes
  input  logic                  param_valid_i,
  input  logic [FLOW_W-1:0]     param_flow_i,
  input  flow_params_t          param_i,

  // Departures
  input  logic                  depart_valid_i,
  input  depart_t               depart_i,
  output logic                  depart_ready_o,

  // Packet memory, read
  output logic [AXI_ID_W-1:0]   m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
  output logic [7:0]            m_axi_arlen_o,
  output logic [2:0]            m_axi_arsize_o,
  output logic [1:0]            m_axi_arburst_o,
  output logic                  m_axi_arlock_o,
  output logic [3:0]            m_axi_arcache_o,
  output logic [2:0]            m_axi_arprot_o,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]   m_axi_rid_i,
  input  logic [DATA_W-1:0]     m_axi_rdata_i,
  input  logic [1:0]            m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,

  // Transmit
  output logic [DATA_W-1:0]     tx_tdata_o,
  output logic [KEEP_W-1:0]     tx_tkeep_o,
  output logic                  tx_tlast_o,
  output logic                  tx_tvalid_o,
  input  logic                  tx_tready_i,

  // Slot release
  output logic                  free_valid_o,
  output free_t                 free_o,
  input  logic                  free_ready_i,

  // Counters and errors
  output logic                  cnt_valid_o,
  output egress_count_t         cnt_o,
  output logic                  read_error_o
);

`include "sps_assert.svh"

  // ===========================================================================
  // Reader
  // ===========================================================================

  logic                 beat_valid;
  logic [DATA_W-1:0]    beat_data;
  logic                 beat_first;
  logic                 beat_last;
  logic                 beat_error;
  edit_ctx_t            beat_ctx;
  logic                 buf_read;
  logic [RELEASE_W-1:0] end_release;
  logic                 end_valid;

  sps_egress_reader u_reader (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .param_valid_i   (param_valid_i),
    .param_flow_i    (param_flow_i),
    .param_i         (param_i),
    .depart_valid_i  (depart_valid_i),
    .depart_i        (depart_i),
    .depart_ready_o  (depart_ready_o),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arlock_o  (m_axi_arlock_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .beat_valid_o    (beat_valid),
    .beat_data_o     (beat_data),
    .beat_first_o    (beat_first),
    .beat_last_o     (beat_last),
    .beat_error_o    (beat_error),
    .beat_ctx_o      (beat_ctx),
    .buf_read_i      (buf_read),
    .end_release_i   (end_release),
    .free_valid_o    (free_valid_o),
    .free_o          (free_o),
    .free_ready_i    (free_ready_i),
    .read_error_o    (read_error_o)
  );

  // ===========================================================================
  // Editor
  // ===========================================================================

  logic                 wr_valid;
  buf_beat_t            wr_beat;
  logic                 wr_flush;
  logic [L2_VLAN_W-1:0] wr_flush_data;
  logic                 end_error;

  sps_egress_editor u_editor (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .beat_valid_i    (beat_valid),
    .beat_data_i     (beat_data),
    .beat_first_i    (beat_first),
    .beat_last_i     (beat_last),
    .beat_error_i    (beat_error),
    .beat_ctx_i      (beat_ctx),
    .wr_valid_o      (wr_valid),
    .wr_beat_o       (wr_beat),
    .wr_flush_o      (wr_flush),
    .wr_flush_data_o (wr_flush_data),
    .end_valid_o     (end_valid),
    .end_error_o     (end_error),
    .end_release_o   (end_release)
  );

  // ===========================================================================
  // Data buffer
  // ===========================================================================

  logic      head_valid;
  buf_beat_t head_beat;
  logic      head_pop;

  sps_egress_buffer u_buffer (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wr_valid_i      (wr_valid),
    .wr_beat_i       (wr_beat),
    .wr_flush_i      (wr_flush),
    .wr_flush_data_i (wr_flush_data),
    .end_valid_i     (end_valid),
    .end_error_i     (end_error),
    .head_valid_o    (head_valid),
    .head_beat_o     (head_beat),
    .head_pop_i      (head_pop),
    .read_o          (buf_read)
  );

  // ===========================================================================
  // Launch
  // ===========================================================================

  sps_egress_launch u_launch (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .now_i        (now_i),
    .head_valid_i (head_valid),
    .head_beat_i  (head_beat),
    .head_pop_o   (head_pop),
    .tx_tdata_o   (tx_tdata_o),
    .tx_tkeep_o   (tx_tkeep_o),
    .tx_tlast_o   (tx_tlast_o),
    .tx_tvalid_o  (tx_tvalid_o),
    .tx_tready_i  (tx_tready_i),
    .cnt_valid_o  (cnt_valid_o),
    .cnt_o        (cnt_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Buffer beats in use never pass the reservation held for them
  `SPS_ASSERT(a_reservation_held, u_buffer.used <= BUF_PTR_W'(u_reader.reserved_q))
  `SPS_ASSERT_KNOWN(a_free_valid_known, free_valid_o)
  `SPS_ASSERT_KNOWN(a_read_error_known, read_error_o)

endmodule
