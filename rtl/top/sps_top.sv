// =============================================================================
// sps_top.sv : seamless protection switching engine
// =============================================================================

module sps_top
  import sps_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [TIME_W-1:0]      sys_time_i,

  // Receive leg 0
  input  logic [DATA_W-1:0]      rx0_axis_tdata_i,
  input  logic [KEEP_W-1:0]      rx0_axis_tkeep_i,
  input  logic                   rx0_axis_tlast_i,
  input  logic                   rx0_axis_tuser_i,
  input  logic                   rx0_axis_tvalid_i,

  // Receive leg 1
  input  logic [DATA_W-1:0]      rx1_axis_tdata_i,
  input  logic [KEEP_W-1:0]      rx1_axis_tkeep_i,
  input  logic                   rx1_axis_tlast_i,
  input  logic                   rx1_axis_tuser_i,
  input  logic                   rx1_axis_tvalid_i,

  // Transmit
  output logic [DATA_W-1:0]      tx_axis_tdata_o,
  output logic [KEEP_W-1:0]      tx_axis_tkeep_o,
  output logic                   tx_axis_tlast_o,
  output logic                   tx_axis_tvalid_o,
  input  logic                   tx_axis_tready_i,

  // Packet memory, write
  output logic [AXI_ID_W-1:0]    m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]  m_axi_awaddr_o,
  output logic [7:0]             m_axi_awlen_o,
  output logic [2:0]             m_axi_awsize_o,
  output logic [1:0]             m_axi_awburst_o,
  output logic                   m_axi_awlock_o,
  output logic [3:0]             m_axi_awcache_o,
  output logic [2:0]             m_axi_awprot_o,
  output logic                   m_axi_awvalid_o,
  input  logic                   m_axi_awready_i,
  output logic [DATA_W-1:0]      m_axi_wdata_o,
  output logic [KEEP_W-1:0]      m_axi_wstrb_o,
  output logic                   m_axi_wlast_o,
  output logic                   m_axi_wvalid_o,
  input  logic                   m_axi_wready_i,
  input  logic [AXI_ID_W-1:0]    m_axi_bid_i,
  input  logic [1:0]             m_axi_bresp_i,
  input  logic                   m_axi_bvalid_i,
  output logic                   m_axi_bready_o,

  // Packet memory, read
  output logic [AXI_ID_W-1:0]    m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0]  m_axi_araddr_o,
  output logic [7:0]             m_axi_arlen_o,
  output logic [2:0]             m_axi_arsize_o,
  output logic [1:0]             m_axi_arburst_o,
  output logic                   m_axi_arlock_o,
  output logic [3:0]             m_axi_arcache_o,
  output logic [2:0]             m_axi_arprot_o,
  output logic                   m_axi_arvalid_o,
  input  logic                   m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]    m_axi_rid_i,
  input  logic [DATA_W-1:0]      m_axi_rdata_i,
  input  logic [1:0]             m_axi_rresp_i,
  input  logic                   m_axi_rlast_i,
  input  logic                   m_axi_rvalid_i,
  output logic                   m_axi_rready_o,

  // Control
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [2:0]             s_axil_awprot_i,
  input  logic                   s_axil_awvalid_i,
  output logic                   s_axil_awready_o,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
  input  logic [3:0]             s_axil_wstrb_i,
  input  logic                   s_axil_wvalid_i,
  output logic                   s_axil_wready_o,
  output logic [1:0]             s_axil_bresp_o,
  output logic                   s_axil_bvalid_o,
  input  logic                   s_axil_bready_i,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [2:0]             s_axil_arprot_i,
  input  logic                   s_axil_arvalid_i,
  output logic                   s_axil_arready_o,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
  output logic [1:0]             s_axil_rresp_o,
  output logic                   s_axil_rvalid_o,
  input  logic                   s_axil_rready_i,

  output logic                   irq_o
);

`include "sps_assert.svh"

  // ===========================================================================
  // Reset and time
  // ===========================================================================

  logic              rst_n;
  logic [TIME_W-1:0] now;

  sps_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  sps_time_base u_time_base (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .sys_time_i (sys_time_i),
    .now_o      (now)
  );

  // ===========================================================================
  // Configuration and initialization
  // ===========================================================================

  global_cfg_t       cfg;
  logic              param_valid;
  logic [FLOW_W-1:0] param_flow;
  flow_params_t      param;

  logic              lookup_init_done;
  logic              merge_init_done;
  logic              playout_init_done;
  logic              shaper_init_done;
  logic              stats_init_done;
  logic              init_done;
  logic              rx_ready;

  assign init_done = lookup_init_done & merge_init_done & playout_init_done
                   & shaper_init_done & stats_init_done;
  assign rx_ready  = init_done & cfg.rx_enable;

  // ===========================================================================
  // Receive parsers
  // ===========================================================================

  logic                 desc_valid     [NUM_LEGS];
  rx_desc_t             desc           [NUM_LEGS];
  logic                 desc_ready     [NUM_LEGS];
  logic                 buf_rd_en      [NUM_LEGS];
  logic [LEGBUF_AW-1:0] buf_rd_addr    [NUM_LEGS];
  logic [DATA_W-1:0]    buf_rd_data    [NUM_LEGS];
  logic                 buf_free_valid [NUM_LEGS];
  logic [BEATS_W-1:0]   buf_free_beats [NUM_LEGS];
  logic                 rx_cnt_valid   [NUM_LEGS];
  leg_count_t           rx_cnt         [NUM_LEGS];

  sps_rx_parser #(
    .LEG (0)
  ) u_rx_parser0 (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .now_i            (now),
    .ready_i          (rx_ready),
    .rx_tdata_i       (rx0_axis_tdata_i),
    .rx_tkeep_i       (rx0_axis_tkeep_i),
    .rx_tlast_i       (rx0_axis_tlast_i),
    .rx_tuser_i       (rx0_axis_tuser_i),
    .rx_tvalid_i      (rx0_axis_tvalid_i),
    .desc_valid_o     (desc_valid[0]),
    .desc_o           (desc[0]),
    .desc_ready_i     (desc_ready[0]),
    .buf_rd_en_i      (buf_rd_en[0]),
    .buf_rd_addr_i    (buf_rd_addr[0]),
    .buf_rd_data_o    (buf_rd_data[0]),
    .buf_free_valid_i (buf_free_valid[0]),
    .buf_free_beats_i (buf_free_beats[0]),
    .cnt_valid_o      (rx_cnt_valid[0]),
    .cnt_o            (rx_cnt[0])
  );

  sps_rx_parser #(
    .LEG (1)
  ) u_rx_parser1 (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .now_i            (now),
    .ready_i          (rx_ready),
    .rx_tdata_i       (rx1_axis_tdata_i),
    .rx_tkeep_i       (rx1_axis_tkeep_i),
    .rx_tlast_i       (rx1_axis_tlast_i),
    .rx_tuser_i       (rx1_axis_tuser_i),
    .rx_tvalid_i      (rx1_axis_tvalid_i),
    .desc_valid_o     (desc_valid[1]),
    .desc_o           (desc[1]),
    .desc_ready_i     (desc_ready[1]),
    .buf_rd_en_i      (buf_rd_en[1]),
    .buf_rd_addr_i    (buf_rd_addr[1]),
    .buf_rd_data_o    (buf_rd_data[1]),
    .buf_free_valid_i (buf_free_valid[1]),
    .buf_free_beats_i (buf_free_beats[1]),
    .cnt_valid_o      (rx_cnt_valid[1]),
    .cnt_o            (rx_cnt[1])
  );

  // ===========================================================================
  // Flow lookup
  // ===========================================================================

  logic                  cmd_valid;
  flow_cmd_t             cmd;
  logic                  cmd_ready;
  logic                  stage_valid;
  lk_stage_t             stage;
  logic                  stage_clear;
  logic [3:0]            stage_count;
  logic                  commit;
  logic                  commit_busy;
  logic                  commit_done;
  logic                  lk_read_valid;
  logic [1:0]            lk_read_way;
  logic [LK_INDEX_W-1:0] lk_read_index;
  logic                  lk_read_done;
  lk_entry_t             lk_read_entry;
  logic                  lk_event_valid;
  lk_event_t             lk_event;
  logic                  lk_event_ready;
  logic                  lk_cnt_valid;
  leg_count_t            lk_cnt;

  sps_flow_lookup u_flow_lookup (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .desc0_valid_i  (desc_valid[0]),
    .desc0_i        (desc[0]),
    .desc0_ready_o  (desc_ready[0]),
    .desc1_valid_i  (desc_valid[1]),
    .desc1_i        (desc[1]),
    .desc1_ready_o  (desc_ready[1]),
    .cmd_valid_i    (cmd_valid),
    .cmd_i          (cmd),
    .cmd_ready_o    (cmd_ready),
    .stage_valid_i  (stage_valid),
    .stage_i        (stage),
    .stage_clear_i  (stage_clear),
    .stage_count_o  (stage_count),
    .commit_i       (commit),
    .commit_busy_o  (commit_busy),
    .commit_done_o  (commit_done),
    .read_valid_i   (lk_read_valid),
    .read_way_i     (lk_read_way),
    .read_index_i   (lk_read_index),
    .read_done_o    (lk_read_done),
    .read_entry_o   (lk_read_entry),
    .event_valid_o  (lk_event_valid),
    .event_o        (lk_event),
    .event_ready_i  (lk_event_ready),
    .cnt_valid_o    (lk_cnt_valid),
    .cnt_o          (lk_cnt),
    .init_done_o    (lookup_init_done)
  );

  // ===========================================================================
  // Merge and slot manager
  // ===========================================================================

  logic                 free_egress_valid;
  free_t                free_egress;
  logic                 free_egress_ready;
  logic                 free_playout_valid;
  free_t                free_playout;
  logic                 free_playout_ready;
  logic                 free_shaper_valid;
  free_t                free_shaper;
  logic                 free_shaper_ready;
  logic                 dec_valid;
  decision_t            dec;
  logic                 dec_credit;
  logic                 merge_cnt_valid;
  merge_count_t         merge_cnt;
  logic [NUM_FLOWS-1:0] claimed;

  sps_merge u_merge (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .now_i                (now),
    .cfg_i                (cfg),
    .param_valid_i        (param_valid),
    .param_flow_i         (param_flow),
    .param_i              (param),
    .event_valid_i        (lk_event_valid),
    .event_i              (lk_event),
    .event_ready_o        (lk_event_ready),
    .free_egress_valid_i  (free_egress_valid),
    .free_egress_i        (free_egress),
    .free_egress_ready_o  (free_egress_ready),
    .free_playout_valid_i (free_playout_valid),
    .free_playout_i       (free_playout),
    .free_playout_ready_o (free_playout_ready),
    .free_shaper_valid_i  (free_shaper_valid),
    .free_shaper_i        (free_shaper),
    .free_shaper_ready_o  (free_shaper_ready),
    .dec_valid_o          (dec_valid),
    .dec_o                (dec),
    .dec_credit_i         (dec_credit),
    .cnt_valid_o          (merge_cnt_valid),
    .cnt_o                (merge_cnt),
    .claimed_o            (claimed),
    .init_done_o          (merge_init_done)
  );

  // ===========================================================================
  // Buffer writer
  // ===========================================================================

  logic     written_valid;
  written_t written;
  logic     written_ready;
  logic     write_error;

  sps_buffer_writer u_buffer_writer (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .dec_valid_i       (dec_valid),
    .dec_i             (dec),
    .dec_credit_o      (dec_credit),
    .buf0_rd_en_o      (buf_rd_en[0]),
    .buf0_rd_addr_o    (buf_rd_addr[0]),
    .buf0_rd_data_i    (buf_rd_data[0]),
    .buf0_free_valid_o (buf_free_valid[0]),
    .buf0_free_beats_o (buf_free_beats[0]),
    .buf1_rd_en_o      (buf_rd_en[1]),
    .buf1_rd_addr_o    (buf_rd_addr[1]),
    .buf1_rd_data_i    (buf_rd_data[1]),
    .buf1_free_valid_o (buf_free_valid[1]),
    .buf1_free_beats_o (buf_free_beats[1]),
    .m_axi_awid_o      (m_axi_awid_o),
    .m_axi_awaddr_o    (m_axi_awaddr_o),
    .m_axi_awlen_o     (m_axi_awlen_o),
    .m_axi_awsize_o    (m_axi_awsize_o),
    .m_axi_awburst_o   (m_axi_awburst_o),
    .m_axi_awlock_o    (m_axi_awlock_o),
    .m_axi_awcache_o   (m_axi_awcache_o),
    .m_axi_awprot_o    (m_axi_awprot_o),
    .m_axi_awvalid_o   (m_axi_awvalid_o),
    .m_axi_awready_i   (m_axi_awready_i),
    .m_axi_wdata_o     (m_axi_wdata_o),
    .m_axi_wstrb_o     (m_axi_wstrb_o),
    .m_axi_wlast_o     (m_axi_wlast_o),
    .m_axi_wvalid_o    (m_axi_wvalid_o),
    .m_axi_wready_i    (m_axi_wready_i),
    .m_axi_bid_i       (m_axi_bid_i),
    .m_axi_bresp_i     (m_axi_bresp_i),
    .m_axi_bvalid_i    (m_axi_bvalid_i),
    .m_axi_bready_o    (m_axi_bready_o),
    .written_valid_o   (written_valid),
    .written_o         (written),
    .written_ready_i   (written_ready),
    .write_error_o     (write_error)
  );

  // ===========================================================================
  // Playout
  // ===========================================================================

  logic              release_valid;
  release_t          release_event;
  logic              credit_valid;
  logic [FLOW_W-1:0] credit_flow;
  logic              playout_cnt_valid;
  playout_count_t    playout_cnt;

  sps_playout #(
    .CREDITS (REG_PLACES)
  ) u_playout (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .now_i           (now),
    .cfg_i           (cfg),
    .param_valid_i   (param_valid),
    .param_flow_i    (param_flow),
    .param_i         (param),
    .written_valid_i (written_valid),
    .written_i       (written),
    .written_ready_o (written_ready),
    .release_valid_o (release_valid),
    .release_o       (release_event),
    .credit_valid_i  (credit_valid),
    .credit_flow_i   (credit_flow),
    .free_valid_o    (free_playout_valid),
    .free_o          (free_playout),
    .free_ready_i    (free_playout_ready),
    .cnt_valid_o     (playout_cnt_valid),
    .cnt_o           (playout_cnt),
    .init_done_o     (playout_init_done)
  );

  // ===========================================================================
  // Shaper
  // ===========================================================================

  logic                 depart_valid;
  depart_t              depart;
  logic                 depart_ready;
  logic [NUM_FLOWS-1:0] holding;
  logic                 disable_done_valid;
  logic [FLOW_W-1:0]    disable_done_flow;
  logic                 shaper_cnt_valid;
  shaper_count_t        shaper_cnt;

  sps_shaper u_shaper (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .now_i                (now),
    .cfg_i                (cfg),
    .param_valid_i        (param_valid),
    .param_flow_i         (param_flow),
    .param_i              (param),
    .release_valid_i      (release_valid),
    .release_i            (release_event),
    .credit_valid_o       (credit_valid),
    .credit_flow_o        (credit_flow),
    .depart_valid_o       (depart_valid),
    .depart_o             (depart),
    .depart_ready_i       (depart_ready),
    .free_valid_o         (free_shaper_valid),
    .free_o               (free_shaper),
    .free_ready_i         (free_shaper_ready),
    .holding_o            (holding),
    .disable_done_valid_o (disable_done_valid),
    .disable_done_flow_o  (disable_done_flow),
    .cnt_valid_o          (shaper_cnt_valid),
    .cnt_o                (shaper_cnt),
    .init_done_o          (shaper_init_done)
  );

  // ===========================================================================
  // Egress
  // ===========================================================================

  logic          egress_cnt_valid;
  egress_count_t egress_cnt;
  logic          read_error;

  sps_egress u_egress (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .now_i            (now),
    .cfg_i            (cfg),
    .param_valid_i    (param_valid),
    .param_flow_i     (param_flow),
    .param_i          (param),
    .depart_valid_i   (depart_valid),
    .depart_i         (depart),
    .depart_ready_o   (depart_ready),
    .m_axi_arid_o     (m_axi_arid_o),
    .m_axi_araddr_o   (m_axi_araddr_o),
    .m_axi_arlen_o    (m_axi_arlen_o),
    .m_axi_arsize_o   (m_axi_arsize_o),
    .m_axi_arburst_o  (m_axi_arburst_o),
    .m_axi_arlock_o   (m_axi_arlock_o),
    .m_axi_arcache_o  (m_axi_arcache_o),
    .m_axi_arprot_o   (m_axi_arprot_o),
    .m_axi_arvalid_o  (m_axi_arvalid_o),
    .m_axi_arready_i  (m_axi_arready_i),
    .m_axi_rid_i      (m_axi_rid_i),
    .m_axi_rdata_i    (m_axi_rdata_i),
    .m_axi_rresp_i    (m_axi_rresp_i),
    .m_axi_rlast_i    (m_axi_rlast_i),
    .m_axi_rvalid_i   (m_axi_rvalid_i),
    .m_axi_rready_o   (m_axi_rready_o),
    .tx_tdata_o       (tx_axis_tdata_o),
    .tx_tkeep_o       (tx_axis_tkeep_o),
    .tx_tlast_o       (tx_axis_tlast_o),
    .tx_tvalid_o      (tx_axis_tvalid_o),
    .tx_tready_i      (tx_axis_tready_i),
    .free_valid_o     (free_egress_valid),
    .free_o           (free_egress),
    .free_ready_i     (free_egress_ready),
    .cnt_valid_o      (egress_cnt_valid),
    .cnt_o            (egress_cnt),
    .read_error_o     (read_error)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic               cnt_req_valid;
  cnt_request_t       cnt_req;
  logic               cnt_req_ready;
  logic               cnt_rsp_valid;
  logic [CNT_W-1:0]   cnt_rsp_data;
  logic [NUM_IRQ-1:0] irq_event;

  sps_regs u_regs (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .s_axil_awaddr_i      (s_axil_awaddr_i),
    .s_axil_awprot_i      (s_axil_awprot_i),
    .s_axil_awvalid_i     (s_axil_awvalid_i),
    .s_axil_awready_o     (s_axil_awready_o),
    .s_axil_wdata_i       (s_axil_wdata_i),
    .s_axil_wstrb_i       (s_axil_wstrb_i),
    .s_axil_wvalid_i      (s_axil_wvalid_i),
    .s_axil_wready_o      (s_axil_wready_o),
    .s_axil_bresp_o       (s_axil_bresp_o),
    .s_axil_bvalid_o      (s_axil_bvalid_o),
    .s_axil_bready_i      (s_axil_bready_i),
    .s_axil_araddr_i      (s_axil_araddr_i),
    .s_axil_arprot_i      (s_axil_arprot_i),
    .s_axil_arvalid_i     (s_axil_arvalid_i),
    .s_axil_arready_o     (s_axil_arready_o),
    .s_axil_rdata_o       (s_axil_rdata_o),
    .s_axil_rresp_o       (s_axil_rresp_o),
    .s_axil_rvalid_o      (s_axil_rvalid_o),
    .s_axil_rready_i      (s_axil_rready_i),
    .cfg_o                (cfg),
    .init_done_i          (init_done),
    .param_valid_o        (param_valid),
    .param_flow_o         (param_flow),
    .param_o              (param),
    .cmd_valid_o          (cmd_valid),
    .cmd_o                (cmd),
    .cmd_ready_i          (cmd_ready),
    .disable_done_valid_i (disable_done_valid),
    .disable_done_flow_i  (disable_done_flow),
    .claimed_i            (claimed),
    .holding_i            (holding),
    .stage_valid_o        (stage_valid),
    .stage_o              (stage),
    .stage_clear_o        (stage_clear),
    .stage_count_i        (stage_count),
    .commit_o             (commit),
    .commit_busy_i        (commit_busy),
    .commit_done_i        (commit_done),
    .lk_read_valid_o      (lk_read_valid),
    .lk_read_way_o        (lk_read_way),
    .lk_read_index_o      (lk_read_index),
    .lk_read_done_i       (lk_read_done),
    .lk_read_entry_i      (lk_read_entry),
    .cnt_req_valid_o      (cnt_req_valid),
    .cnt_req_o            (cnt_req),
    .cnt_req_ready_i      (cnt_req_ready),
    .cnt_rsp_valid_i      (cnt_rsp_valid),
    .cnt_rsp_data_i       (cnt_rsp_data),
    .irq_event_i          (irq_event),
    .irq_o                (irq_o)
  );

  // ===========================================================================
  // Statistics
  // ===========================================================================

  sps_stats u_stats (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .rx0_cnt_valid_i     (rx_cnt_valid[0]),
    .rx0_cnt_i           (rx_cnt[0]),
    .rx1_cnt_valid_i     (rx_cnt_valid[1]),
    .rx1_cnt_i           (rx_cnt[1]),
    .lookup_cnt_valid_i  (lk_cnt_valid),
    .lookup_cnt_i        (lk_cnt),
    .merge_cnt_valid_i   (merge_cnt_valid),
    .merge_cnt_i         (merge_cnt),
    .playout_cnt_valid_i (playout_cnt_valid),
    .playout_cnt_i       (playout_cnt),
    .shaper_cnt_valid_i  (shaper_cnt_valid),
    .shaper_cnt_i        (shaper_cnt),
    .egress_cnt_valid_i  (egress_cnt_valid),
    .egress_cnt_i        (egress_cnt),
    .write_error_i       (write_error),
    .read_error_i        (read_error),
    .req_valid_i         (cnt_req_valid),
    .req_i               (cnt_req),
    .req_ready_o         (cnt_req_ready),
    .rsp_valid_o         (cnt_rsp_valid),
    .rsp_data_o          (cnt_rsp_data),
    .irq_event_o         (irq_event),
    .init_done_o         (stats_init_done)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  localparam int unsigned OPEN_W = 9;

  function automatic logic keep_contiguous(input logic [KEEP_W-1:0] keep);
    return keep[0] && ((keep & (keep + 1'b1)) == '0);
  endfunction

`ifdef SPS_ASSERTIONS_ON
  // Requests issued and not yet answered
  logic [OPEN_W-1:0] axil_aw_open_q;
  logic [OPEN_W-1:0] axil_w_open_q;
  logic [OPEN_W-1:0] axil_ar_open_q;
  logic [OPEN_W-1:0] axi_aw_open_q;
  logic [OPEN_W-1:0] axi_wlast_open_q;
  logic [OPEN_W-1:0] axi_ar_open_q;
  logic              axil_b_done;
  logic              axil_r_done;
  logic              axi_b_done;

  assign axil_b_done = s_axil_bvalid_o && s_axil_bready_i;
  assign axil_r_done = s_axil_rvalid_o && s_axil_rready_i;
  assign axi_b_done  = m_axi_bvalid_i && m_axi_bready_o;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      axil_aw_open_q   <= '0;
      axil_w_open_q    <= '0;
      axil_ar_open_q   <= '0;
      axi_aw_open_q    <= '0;
      axi_wlast_open_q <= '0;
      axi_ar_open_q    <= '0;
    end else begin
      axil_aw_open_q   <= axil_aw_open_q + OPEN_W'(s_axil_awvalid_i && s_axil_awready_o)
                                         - OPEN_W'(axil_b_done);
      axil_w_open_q    <= axil_w_open_q + OPEN_W'(s_axil_wvalid_i && s_axil_wready_o)
                                        - OPEN_W'(axil_b_done);
      axil_ar_open_q   <= axil_ar_open_q + OPEN_W'(s_axil_arvalid_i && s_axil_arready_o)
                                         - OPEN_W'(axil_r_done);
      axi_aw_open_q    <= axi_aw_open_q + OPEN_W'(m_axi_awvalid_o && m_axi_awready_i)
                                        - OPEN_W'(axi_b_done);
      axi_wlast_open_q <= axi_wlast_open_q
                          + OPEN_W'(m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o)
                          - OPEN_W'(axi_b_done);
      axi_ar_open_q    <= axi_ar_open_q + OPEN_W'(m_axi_arvalid_o && m_axi_arready_i)
                                        - OPEN_W'(m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i);
    end
  end
`endif

  // Quiet in reset
  `SPS_ARM_IN_RESET(reset_armed_q)

  `SPS_ASSERT(a_reset_no_valid,
              !rst_n |-> !(tx_axis_tvalid_o || m_axi_awvalid_o || m_axi_wvalid_o ||
                           m_axi_arvalid_o || s_axil_bvalid_o || s_axil_rvalid_o),
              clk_i, reset_armed_q)
  `SPS_ASSERT(a_reset_no_ready,
              !rst_n |-> !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o ||
                           m_axi_bready_o || m_axi_rready_o),
              clk_i, reset_armed_q)
  `SPS_ASSERT(a_reset_no_irq, !rst_n |-> !irq_o, clk_i, reset_armed_q)

  // Transmit stream
  `SPS_ASSERT_HANDSHAKE(a_tx, tx_axis_tvalid_o, tx_axis_tready_i,
                        {tx_axis_tdata_o, tx_axis_tkeep_o, tx_axis_tlast_o}, clk_i, rst_n)
  `SPS_ASSERT(a_tx_frame_unbroken,
              (tx_axis_tvalid_o && !(tx_axis_tready_i && tx_axis_tlast_o)) |=> tx_axis_tvalid_o,
              clk_i, rst_n)
  `SPS_ASSERT(a_tx_keep_contiguous, tx_axis_tvalid_o |-> keep_contiguous(tx_axis_tkeep_o),
              clk_i, rst_n)
  `SPS_ASSERT(a_tx_keep_full, (tx_axis_tvalid_o && !tx_axis_tlast_o) |-> &tx_axis_tkeep_o,
              clk_i, rst_n)

  // Receive streams, rules of the MACs
  `SPS_ASSERT(a_rx0_keep_contiguous, rx0_axis_tvalid_i |-> keep_contiguous(rx0_axis_tkeep_i),
              clk_i, rst_n)
  `SPS_ASSERT(a_rx1_keep_contiguous, rx1_axis_tvalid_i |-> keep_contiguous(rx1_axis_tkeep_i),
              clk_i, rst_n)
  `SPS_ASSERT(a_rx0_keep_full, (rx0_axis_tvalid_i && !rx0_axis_tlast_i) |-> &rx0_axis_tkeep_i,
              clk_i, rst_n)
  `SPS_ASSERT(a_rx1_keep_full, (rx1_axis_tvalid_i && !rx1_axis_tlast_i) |-> &rx1_axis_tkeep_i,
              clk_i, rst_n)

  // Packet memory, write
  `SPS_ASSERT_HANDSHAKE(a_axi_aw, m_axi_awvalid_o, m_axi_awready_i,
                        {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                         m_axi_awburst_o, m_axi_awlock_o, m_axi_awcache_o, m_axi_awprot_o},
                        clk_i, rst_n)
  `SPS_ASSERT_HANDSHAKE(a_axi_w, m_axi_wvalid_o, m_axi_wready_i,
                        {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}, clk_i, rst_n)
  `SPS_ASSERT_HANDSHAKE(a_axi_b, m_axi_bvalid_i, m_axi_bready_o, {m_axi_bid_i, m_axi_bresp_i},
                        clk_i, rst_n)
  `SPS_ASSERT(a_axi_b_issued, m_axi_bvalid_i |-> (axi_aw_open_q != '0) && (axi_wlast_open_q != '0),
              clk_i, rst_n)
  `SPS_ASSERT(a_axi_writes_bound, axi_aw_open_q <= OPEN_W'(MAX_WRITES), clk_i, rst_n)

  // Packet memory, read
  `SPS_ASSERT_HANDSHAKE(a_axi_ar, m_axi_arvalid_o, m_axi_arready_i,
                        {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o,
                         m_axi_arburst_o, m_axi_arlock_o, m_axi_arcache_o, m_axi_arprot_o},
                        clk_i, rst_n)
  `SPS_ASSERT_HANDSHAKE(a_axi_r, m_axi_rvalid_i, m_axi_rready_o,
                        {m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}, clk_i, rst_n)
  `SPS_ASSERT(a_axi_r_issued, m_axi_rvalid_i |-> axi_ar_open_q != '0, clk_i, rst_n)
  `SPS_ASSERT(a_axi_reads_bound, axi_ar_open_q <= OPEN_W'(MAX_READS), clk_i, rst_n)

  // Control port
  `SPS_ASSERT_HANDSHAKE(a_axil_aw, s_axil_awvalid_i, s_axil_awready_o,
                        {s_axil_awaddr_i, s_axil_awprot_i}, clk_i, rst_n)
  `SPS_ASSERT_HANDSHAKE(a_axil_w, s_axil_wvalid_i, s_axil_wready_o,
                        {s_axil_wdata_i, s_axil_wstrb_i}, clk_i, rst_n)
  `SPS_ASSERT_HANDSHAKE(a_axil_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_n)
  `SPS_ASSERT_HANDSHAKE(a_axil_ar, s_axil_arvalid_i, s_axil_arready_o,
                        {s_axil_araddr_i, s_axil_arprot_i}, clk_i, rst_n)
  `SPS_ASSERT_HANDSHAKE(a_axil_r, s_axil_rvalid_o, s_axil_rready_i,
                        {s_axil_rdata_o, s_axil_rresp_o}, clk_i, rst_n)
  `SPS_ASSERT(a_axil_b_issued,
              s_axil_bvalid_o |-> (axil_aw_open_q != '0) && (axil_w_open_q != '0), clk_i, rst_n)
  `SPS_ASSERT(a_axil_r_issued, s_axil_rvalid_o |-> axil_ar_open_q != '0, clk_i, rst_n)

  `SPS_ASSERT_KNOWN(a_tx_valid_known, tx_axis_tvalid_o, clk_i, rst_n)
  `SPS_ASSERT_KNOWN(a_axi_valid_known, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o},
                    clk_i, rst_n)
  `SPS_ASSERT_KNOWN(a_axil_valid_known, {s_axil_bvalid_o, s_axil_rvalid_o}, clk_i, rst_n)
  `SPS_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_n)

endmodule
