// =============================================================================
// tb_ptp_top.sv : PTP core harness with one stream per port
// =============================================================================

module tb_ptp_top
  import sps_ptp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // Port 0
  input  logic [DATA_W-1:0]      rx0_axis_tdata_i,
  input  logic [KEEP_W-1:0]      rx0_axis_tkeep_i,
  input  logic                   rx0_axis_tlast_i,
  input  logic                   rx0_axis_tuser_i,
  input  logic                   rx0_axis_tvalid_i,
  input  logic [DATA_W-1:0]      tx0_in_axis_tdata_i,
  input  logic [KEEP_W-1:0]      tx0_in_axis_tkeep_i,
  input  logic                   tx0_in_axis_tlast_i,
  input  logic                   tx0_in_axis_tuser_i,
  input  logic                   tx0_in_axis_tvalid_i,
  output logic                   tx0_in_axis_tready_o,
  output logic [DATA_W-1:0]      tx0_out_axis_tdata_o,
  output logic [KEEP_W-1:0]      tx0_out_axis_tkeep_o,
  output logic                   tx0_out_axis_tlast_o,
  output logic                   tx0_out_axis_tuser_o,
  output logic                   tx0_out_axis_tvalid_o,
  input  logic                   tx0_out_axis_tready_i,

  // Port 1
  input  logic [DATA_W-1:0]      rx1_axis_tdata_i,
  input  logic [KEEP_W-1:0]      rx1_axis_tkeep_i,
  input  logic                   rx1_axis_tlast_i,
  input  logic                   rx1_axis_tuser_i,
  input  logic                   rx1_axis_tvalid_i,
  input  logic [DATA_W-1:0]      tx1_in_axis_tdata_i,
  input  logic [KEEP_W-1:0]      tx1_in_axis_tkeep_i,
  input  logic                   tx1_in_axis_tlast_i,
  input  logic                   tx1_in_axis_tuser_i,
  input  logic                   tx1_in_axis_tvalid_i,
  output logic                   tx1_in_axis_tready_o,
  output logic [DATA_W-1:0]      tx1_out_axis_tdata_o,
  output logic [KEEP_W-1:0]      tx1_out_axis_tkeep_o,
  output logic                   tx1_out_axis_tlast_o,
  output logic                   tx1_out_axis_tuser_o,
  output logic                   tx1_out_axis_tvalid_o,
  input  logic                   tx1_out_axis_tready_i,

  // Port 2
  input  logic [DATA_W-1:0]      rx2_axis_tdata_i,
  input  logic [KEEP_W-1:0]      rx2_axis_tkeep_i,
  input  logic                   rx2_axis_tlast_i,
  input  logic                   rx2_axis_tuser_i,
  input  logic                   rx2_axis_tvalid_i,
  input  logic [DATA_W-1:0]      tx2_in_axis_tdata_i,
  input  logic [KEEP_W-1:0]      tx2_in_axis_tkeep_i,
  input  logic                   tx2_in_axis_tlast_i,
  input  logic                   tx2_in_axis_tuser_i,
  input  logic                   tx2_in_axis_tvalid_i,
  output logic                   tx2_in_axis_tready_o,
  output logic [DATA_W-1:0]      tx2_out_axis_tdata_o,
  output logic [KEEP_W-1:0]      tx2_out_axis_tkeep_o,
  output logic                   tx2_out_axis_tlast_o,
  output logic                   tx2_out_axis_tuser_o,
  output logic                   tx2_out_axis_tvalid_o,
  input  logic                   tx2_out_axis_tready_i,

  // Port 3
  input  logic [DATA_W-1:0]      rx3_axis_tdata_i,
  input  logic [KEEP_W-1:0]      rx3_axis_tkeep_i,
  input  logic                   rx3_axis_tlast_i,
  input  logic                   rx3_axis_tuser_i,
  input  logic                   rx3_axis_tvalid_i,
  input  logic [DATA_W-1:0]      tx3_in_axis_tdata_i,
  input  logic [KEEP_W-1:0]      tx3_in_axis_tkeep_i,
  input  logic                   tx3_in_axis_tlast_i,
  input  logic                   tx3_in_axis_tuser_i,
  input  logic                   tx3_in_axis_tvalid_i,
  output logic                   tx3_in_axis_tready_o,
  output logic [DATA_W-1:0]      tx3_out_axis_tdata_o,
  output logic [KEEP_W-1:0]      tx3_out_axis_tkeep_o,
  output logic                   tx3_out_axis_tlast_o,
  output logic                   tx3_out_axis_tuser_o,
  output logic                   tx3_out_axis_tvalid_o,
  input  logic                   tx3_out_axis_tready_i,

  // External events and clock outputs
  input  logic [EXT_INPUTS-1:0]  ext_event_i,
  output logic                   pps_o,
  output logic                   perout_o,
  output logic [SEC_W+NS_W-1:0]  ptp_time_o,
  output logic                   ptp_step_o,
  output logic [SYS_OUT_W-1:0]   sys_time_o,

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

  output logic                   irq_o,

  // Handshakes and levels gathered for the monitor
  output logic [19:0]            mon_stream_o,
  output logic [9:0]             mon_axil_o,
  output logic [6:0]             mon_misc_o
);

  localparam int unsigned PORTS = 4;

  logic [PORTS-1:0][DATA_W-1:0] rx_tdata;
  logic [PORTS-1:0][KEEP_W-1:0] rx_tkeep;
  logic [PORTS-1:0]             rx_tlast;
  logic [PORTS-1:0]             rx_tuser;
  logic [PORTS-1:0]             rx_tvalid;

  logic [PORTS-1:0][DATA_W-1:0] tx_in_tdata;
  logic [PORTS-1:0][KEEP_W-1:0] tx_in_tkeep;
  logic [PORTS-1:0]             tx_in_tlast;
  logic [PORTS-1:0]             tx_in_tuser;
  logic [PORTS-1:0]             tx_in_tvalid;
  logic [PORTS-1:0]             tx_in_tready;

  logic [PORTS-1:0][DATA_W-1:0] tx_out_tdata;
  logic [PORTS-1:0][KEEP_W-1:0] tx_out_tkeep;
  logic [PORTS-1:0]             tx_out_tlast;
  logic [PORTS-1:0]             tx_out_tuser;
  logic [PORTS-1:0]             tx_out_tvalid;
  logic [PORTS-1:0]             tx_out_tready;

  // Port 0
  assign rx_tdata[0]  = rx0_axis_tdata_i;
  assign rx_tkeep[0]  = rx0_axis_tkeep_i;
  assign rx_tlast[0]  = rx0_axis_tlast_i;
  assign rx_tuser[0]  = rx0_axis_tuser_i;
  assign rx_tvalid[0] = rx0_axis_tvalid_i;
  assign tx_in_tdata[0]  = tx0_in_axis_tdata_i;
  assign tx_in_tkeep[0]  = tx0_in_axis_tkeep_i;
  assign tx_in_tlast[0]  = tx0_in_axis_tlast_i;
  assign tx_in_tuser[0]  = tx0_in_axis_tuser_i;
  assign tx_in_tvalid[0] = tx0_in_axis_tvalid_i;
  assign tx_out_tready[0] = tx0_out_axis_tready_i;
  assign tx0_in_axis_tready_o  = tx_in_tready[0];
  assign tx0_out_axis_tdata_o  = tx_out_tdata[0];
  assign tx0_out_axis_tkeep_o  = tx_out_tkeep[0];
  assign tx0_out_axis_tlast_o  = tx_out_tlast[0];
  assign tx0_out_axis_tuser_o  = tx_out_tuser[0];
  assign tx0_out_axis_tvalid_o = tx_out_tvalid[0];

  // Port 1
  assign rx_tdata[1]  = rx1_axis_tdata_i;
  assign rx_tkeep[1]  = rx1_axis_tkeep_i;
  assign rx_tlast[1]  = rx1_axis_tlast_i;
  assign rx_tuser[1]  = rx1_axis_tuser_i;
  assign rx_tvalid[1] = rx1_axis_tvalid_i;
  assign tx_in_tdata[1]  = tx1_in_axis_tdata_i;
  assign tx_in_tkeep[1]  = tx1_in_axis_tkeep_i;
  assign tx_in_tlast[1]  = tx1_in_axis_tlast_i;
  assign tx_in_tuser[1]  = tx1_in_axis_tuser_i;
  assign tx_in_tvalid[1] = tx1_in_axis_tvalid_i;
  assign tx_out_tready[1] = tx1_out_axis_tready_i;
  assign tx1_in_axis_tready_o  = tx_in_tready[1];
  assign tx1_out_axis_tdata_o  = tx_out_tdata[1];
  assign tx1_out_axis_tkeep_o  = tx_out_tkeep[1];
  assign tx1_out_axis_tlast_o  = tx_out_tlast[1];
  assign tx1_out_axis_tuser_o  = tx_out_tuser[1];
  assign tx1_out_axis_tvalid_o = tx_out_tvalid[1];

  // Port 2
  assign rx_tdata[2]  = rx2_axis_tdata_i;
  assign rx_tkeep[2]  = rx2_axis_tkeep_i;
  assign rx_tlast[2]  = rx2_axis_tlast_i;
  assign rx_tuser[2]  = rx2_axis_tuser_i;
  assign rx_tvalid[2] = rx2_axis_tvalid_i;
  assign tx_in_tdata[2]  = tx2_in_axis_tdata_i;
  assign tx_in_tkeep[2]  = tx2_in_axis_tkeep_i;
  assign tx_in_tlast[2]  = tx2_in_axis_tlast_i;
  assign tx_in_tuser[2]  = tx2_in_axis_tuser_i;
  assign tx_in_tvalid[2] = tx2_in_axis_tvalid_i;
  assign tx_out_tready[2] = tx2_out_axis_tready_i;
  assign tx2_in_axis_tready_o  = tx_in_tready[2];
  assign tx2_out_axis_tdata_o  = tx_out_tdata[2];
  assign tx2_out_axis_tkeep_o  = tx_out_tkeep[2];
  assign tx2_out_axis_tlast_o  = tx_out_tlast[2];
  assign tx2_out_axis_tuser_o  = tx_out_tuser[2];
  assign tx2_out_axis_tvalid_o = tx_out_tvalid[2];

  // Port 3
  assign rx_tdata[3]  = rx3_axis_tdata_i;
  assign rx_tkeep[3]  = rx3_axis_tkeep_i;
  assign rx_tlast[3]  = rx3_axis_tlast_i;
  assign rx_tuser[3]  = rx3_axis_tuser_i;
  assign rx_tvalid[3] = rx3_axis_tvalid_i;
  assign tx_in_tdata[3]  = tx3_in_axis_tdata_i;
  assign tx_in_tkeep[3]  = tx3_in_axis_tkeep_i;
  assign tx_in_tlast[3]  = tx3_in_axis_tlast_i;
  assign tx_in_tuser[3]  = tx3_in_axis_tuser_i;
  assign tx_in_tvalid[3] = tx3_in_axis_tvalid_i;
  assign tx_out_tready[3] = tx3_out_axis_tready_i;
  assign tx3_in_axis_tready_o  = tx_in_tready[3];
  assign tx3_out_axis_tdata_o  = tx_out_tdata[3];
  assign tx3_out_axis_tkeep_o  = tx_out_tkeep[3];
  assign tx3_out_axis_tlast_o  = tx_out_tlast[3];
  assign tx3_out_axis_tuser_o  = tx_out_tuser[3];
  assign tx3_out_axis_tvalid_o = tx_out_tvalid[3];

  // Monitor words
  assign mon_stream_o = {tx_out_tready, tx_out_tvalid, tx_in_tready, tx_in_tvalid, rx_tvalid};
  assign mon_axil_o   = {s_axil_rready_i, s_axil_rvalid_o, s_axil_arready_o, s_axil_arvalid_i,
                         s_axil_bready_i, s_axil_bvalid_o, s_axil_wready_o, s_axil_wvalid_i,
                         s_axil_awready_o, s_axil_awvalid_i};
  assign mon_misc_o   = {rst_ni, ext_event_i, irq_o, ptp_step_o, perout_o, pps_o};

  sps_ptp_top #(
    .PORTS(PORTS)
  ) u_top (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .rx_axis_tdata_i     (rx_tdata),
    .rx_axis_tkeep_i     (rx_tkeep),
    .rx_axis_tlast_i     (rx_tlast),
    .rx_axis_tuser_i     (rx_tuser),
    .rx_axis_tvalid_i    (rx_tvalid),
    .tx_in_axis_tdata_i  (tx_in_tdata),
    .tx_in_axis_tkeep_i  (tx_in_tkeep),
    .tx_in_axis_tlast_i  (tx_in_tlast),
    .tx_in_axis_tuser_i  (tx_in_tuser),
    .tx_in_axis_tvalid_i (tx_in_tvalid),
    .tx_in_axis_tready_o (tx_in_tready),
    .tx_out_axis_tdata_o (tx_out_tdata),
    .tx_out_axis_tkeep_o (tx_out_tkeep),
    .tx_out_axis_tlast_o (tx_out_tlast),
    .tx_out_axis_tuser_o (tx_out_tuser),
    .tx_out_axis_tvalid_o(tx_out_tvalid),
    .tx_out_axis_tready_i(tx_out_tready),
    .ext_event_i         (ext_event_i),
    .pps_o               (pps_o),
    .perout_o            (perout_o),
    .ptp_time_o          (ptp_time_o),
    .ptp_step_o          (ptp_step_o),
    .sys_time_o          (sys_time_o),
    .s_axil_awaddr_i     (s_axil_awaddr_i),
    .s_axil_awprot_i     (s_axil_awprot_i),
    .s_axil_awvalid_i    (s_axil_awvalid_i),
    .s_axil_awready_o    (s_axil_awready_o),
    .s_axil_wdata_i      (s_axil_wdata_i),
    .s_axil_wstrb_i      (s_axil_wstrb_i),
    .s_axil_wvalid_i     (s_axil_wvalid_i),
    .s_axil_wready_o     (s_axil_wready_o),
    .s_axil_bresp_o      (s_axil_bresp_o),
    .s_axil_bvalid_o     (s_axil_bvalid_o),
    .s_axil_bready_i     (s_axil_bready_i),
    .s_axil_araddr_i     (s_axil_araddr_i),
    .s_axil_arprot_i     (s_axil_arprot_i),
    .s_axil_arvalid_i    (s_axil_arvalid_i),
    .s_axil_arready_o    (s_axil_arready_o),
    .s_axil_rdata_o      (s_axil_rdata_o),
    .s_axil_rresp_o      (s_axil_rresp_o),
    .s_axil_rvalid_o     (s_axil_rvalid_o),
    .s_axil_rready_i     (s_axil_rready_i),
    .irq_o               (irq_o)
  );

endmodule
