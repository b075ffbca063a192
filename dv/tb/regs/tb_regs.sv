// =============================================================================
// tb_regs.sv : registers and statistics under test
// =============================================================================

module tb_regs
  import sps_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // AXI4-Lite, named for the bus driver
  input  logic [AXIL_ADDR_W-1:0]       s_axil_awaddr,
  input  logic [2:0]                   s_axil_awprot,
  input  logic                         s_axil_awvalid,
  output logic                         s_axil_awready,
  input  logic [AXIL_DATA_W-1:0]       s_axil_wdata,
  input  logic [3:0]                   s_axil_wstrb,
  input  logic                         s_axil_wvalid,
  output logic                         s_axil_wready,
  output logic [1:0]                   s_axil_bresp,
  output logic                         s_axil_bvalid,
  input  logic                         s_axil_bready,
  input  logic [AXIL_ADDR_W-1:0]       s_axil_araddr,
  input  logic [2:0]                   s_axil_arprot,
  input  logic                         s_axil_arvalid,
  output logic                         s_axil_arready,
  output logic [AXIL_DATA_W-1:0]       s_axil_rdata,
  output logic [1:0]                   s_axil_rresp,
  output logic                         s_axil_rvalid,
  input  logic                         s_axil_rready,

  // Configuration
  output logic [$bits(global_cfg_t)-1:0]  cfg_o,
  input  logic                            units_init_done_i,
  output logic                            param_valid_o,
  output logic [FLOW_W-1:0]               param_flow_o,
  output logic [$bits(flow_params_t)-1:0] param_o,

  // Flow commands
  output logic                            cmd_valid_o,
  output logic [$bits(flow_cmd_t)-1:0]    cmd_o,
  input  logic                            cmd_ready_i,
  input  logic                            disable_done_valid_i,
  input  logic [FLOW_W-1:0]               disable_done_flow_i,
  input  logic [NUM_FLOWS-1:0]            claimed_i,
  input  logic [NUM_FLOWS-1:0]            holding_i,

  // Lookup
  output logic                            stage_valid_o,
  output logic [$bits(lk_stage_t)-1:0]    stage_o,
  output logic                            stage_clear_o,
  input  logic [3:0]                      stage_count_i,
  output logic                            commit_o,
  input  logic                            commit_busy_i,
  input  logic                            commit_done_i,
  output logic                            lk_read_valid_o,
  output logic [1:0]                      lk_read_way_o,
  output logic [LK_INDEX_W-1:0]           lk_read_index_o,
  input  logic                            lk_read_done_i,
  input  logic [$bits(lk_entry_t)-1:0]    lk_read_entry_i,

  // Count events
  input  logic                            rx0_cnt_valid_i,
  input  logic [$bits(leg_count_t)-1:0]   rx0_cnt_i,
  input  logic                            rx1_cnt_valid_i,
  input  logic [$bits(leg_count_t)-1:0]   rx1_cnt_i,
  input  logic                            lookup_cnt_valid_i,
  input  logic [$bits(leg_count_t)-1:0]   lookup_cnt_i,
  input  logic                            merge_cnt_valid_i,
  input  logic [$bits(merge_count_t)-1:0] merge_cnt_i,
  input  logic                            playout_cnt_valid_i,
  input  logic [$bits(playout_count_t)-1:0] playout_cnt_i,
  input  logic                            shaper_cnt_valid_i,
  input  logic [$bits(shaper_count_t)-1:0] shaper_cnt_i,
  input  logic                            egress_cnt_valid_i,
  input  logic [$bits(egress_count_t)-1:0] egress_cnt_i,
  input  logic                            write_error_i,
  input  logic                            read_error_i,

  // Observation
  output logic                            cnt_req_valid_o,
  output logic                            cnt_req_ready_o,
  output logic                            cnt_rsp_valid_o,
  output logic                            stats_init_done_o,
  output logic                            irq_o
);

  logic               init_done;
  logic               stats_init_done;
  cnt_request_t       cnt_req;
  logic               cnt_req_valid;
  logic               cnt_req_ready;
  logic               cnt_rsp_valid;
  logic [CNT_W-1:0]   cnt_rsp_data;
  logic [NUM_IRQ-1:0] irq_event;
  global_cfg_t        cfg;
  flow_params_t       param;
  flow_cmd_t          cmd;
  lk_stage_t          stage;

  assign init_done         = units_init_done_i && stats_init_done;
  assign cfg_o             = cfg;
  assign param_o           = param;
  assign cmd_o             = cmd;
  assign stage_o           = stage;
  assign cnt_req_valid_o   = cnt_req_valid;
  assign cnt_req_ready_o   = cnt_req_ready;
  assign cnt_rsp_valid_o   = cnt_rsp_valid;
  assign stats_init_done_o = stats_init_done;

  sps_regs u_regs (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .s_axil_awaddr_i      (s_axil_awaddr),
    .s_axil_awprot_i      (s_axil_awprot),
    .s_axil_awvalid_i     (s_axil_awvalid),
    .s_axil_awready_o     (s_axil_awready),
    .s_axil_wdata_i       (s_axil_wdata),
    .s_axil_wstrb_i       (s_axil_wstrb),
    .s_axil_wvalid_i      (s_axil_wvalid),
    .s_axil_wready_o      (s_axil_wready),
    .s_axil_bresp_o       (s_axil_bresp),
    .s_axil_bvalid_o      (s_axil_bvalid),
    .s_axil_bready_i      (s_axil_bready),
    .s_axil_araddr_i      (s_axil_araddr),
    .s_axil_arprot_i      (s_axil_arprot),
    .s_axil_arvalid_i     (s_axil_arvalid),
    .s_axil_arready_o     (s_axil_arready),
    .s_axil_rdata_o       (s_axil_rdata),
    .s_axil_rresp_o       (s_axil_rresp),
    .s_axil_rvalid_o      (s_axil_rvalid),
    .s_axil_rready_i      (s_axil_rready),
    .cfg_o                (cfg),
    .init_done_i          (init_done),
    .param_valid_o        (param_valid_o),
    .param_flow_o         (param_flow_o),
    .param_o              (param),
    .cmd_valid_o          (cmd_valid_o),
    .cmd_o                (cmd),
    .cmd_ready_i          (cmd_ready_i),
    .disable_done_valid_i (disable_done_valid_i),
    .disable_done_flow_i  (disable_done_flow_i),
    .claimed_i            (claimed_i),
    .holding_i            (holding_i),
    .stage_valid_o        (stage_valid_o),
    .stage_o              (stage),
    .stage_clear_o        (stage_clear_o),
    .stage_count_i        (stage_count_i),
    .commit_o             (commit_o),
    .commit_busy_i        (commit_busy_i),
    .commit_done_i        (commit_done_i),
    .lk_read_valid_o      (lk_read_valid_o),
    .lk_read_way_o        (lk_read_way_o),
    .lk_read_index_o      (lk_read_index_o),
    .lk_read_done_i       (lk_read_done_i),
    .lk_read_entry_i      (lk_entry_t'(lk_read_entry_i)),
    .cnt_req_valid_o      (cnt_req_valid),
    .cnt_req_o            (cnt_req),
    .cnt_req_ready_i      (cnt_req_ready),
    .cnt_rsp_valid_i      (cnt_rsp_valid),
    .cnt_rsp_data_i       (cnt_rsp_data),
    .irq_event_i          (irq_event),
    .irq_o                (irq_o)
  );

  sps_stats u_stats (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .rx0_cnt_valid_i     (rx0_cnt_valid_i),
    .rx0_cnt_i           (leg_count_t'(rx0_cnt_i)),
    .rx1_cnt_valid_i     (rx1_cnt_valid_i),
    .rx1_cnt_i           (leg_count_t'(rx1_cnt_i)),
    .lookup_cnt_valid_i  (lookup_cnt_valid_i),
    .lookup_cnt_i        (leg_count_t'(lookup_cnt_i)),
    .merge_cnt_valid_i   (merge_cnt_valid_i),
    .merge_cnt_i         (merge_count_t'(merge_cnt_i)),
    .playout_cnt_valid_i (playout_cnt_valid_i),
    .playout_cnt_i       (playout_count_t'(playout_cnt_i)),
    .shaper_cnt_valid_i  (shaper_cnt_valid_i),
    .shaper_cnt_i        (shaper_count_t'(shaper_cnt_i)),
    .egress_cnt_valid_i  (egress_cnt_valid_i),
    .egress_cnt_i        (egress_count_t'(egress_cnt_i)),
    .write_error_i       (write_error_i),
    .read_error_i        (read_error_i),
    .req_valid_i         (cnt_req_valid),
    .req_i               (cnt_req),
    .req_ready_o         (cnt_req_ready),
    .rsp_valid_o         (cnt_rsp_valid),
    .rsp_data_o          (cnt_rsp_data),
    .irq_event_o         (irq_event),
    .init_done_o         (stats_init_done)
  );

endmodule
