// =============================================================================
// tb_egress.sv : egress wrapper for the cocotb testbench
// =============================================================================

module tb_egress
  import sps_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // Time base
  input  logic [TIME_W-1:0]             now_start,
  input  logic                          now_load,
  output logic [TIME_W-1:0]             now,

  // Configuration
  input  logic [AXI_ADDR_W-1:0]         buf_base,
  input  logic [15:0]                   egress_latency,

  // Parameter writes and departures, packed as in sps_pkg
  input  logic                          param_valid,
  input  logic [FLOW_W-1:0]             param_flow,
  input  logic [$bits(flow_params_t)-1:0] param,
  input  logic                          depart_valid,
  input  logic [$bits(depart_t)-1:0]    depart,
  output logic                          depart_ready,

  // Packet memory, read
  output logic [AXI_ID_W-1:0]           m_axi_arid,
  output logic [AXI_ADDR_W-1:0]         m_axi_araddr,
  output logic [7:0]                    m_axi_arlen,
  output logic [2:0]                    m_axi_arsize,
  output logic [1:0]                    m_axi_arburst,
  output logic                          m_axi_arlock,
  output logic [3:0]                    m_axi_arcache,
  output logic [2:0]                    m_axi_arprot,
  output logic                          m_axi_arvalid,
  input  logic                          m_axi_arready,
  input  logic [AXI_ID_W-1:0]           m_axi_rid,
  input  logic [DATA_W-1:0]             m_axi_rdata,
  input  logic [1:0]                    m_axi_rresp,
  input  logic                          m_axi_rlast,
  input  logic                          m_axi_rvalid,
  output logic                          m_axi_rready,

  // Transmit
  output logic [DATA_W-1:0]             tx_tdata,
  output logic [KEEP_W-1:0]             tx_tkeep,
  output logic                          tx_tlast,
  output logic                          tx_tvalid,
  input  logic                          tx_tready,

  // Slot release, counters, errors
  output logic                          free_valid,
  output logic [$bits(free_t)-1:0]      free,
  input  logic                          free_ready,
  output logic                          cnt_valid,
  output logic [$bits(egress_count_t)-1:0] cnt,
  output logic                          read_error
);

  // ===========================================================================
  // Clock
  // ===========================================================================

  // The clock is held low until its first falling edge, so a random power-up
  // value cannot make an edge before reset is applied.
  logic clk_on;
  logic dut_clk;

  initial clk_on = 1'b0;

  always @(negedge clk) begin
    clk_on <= 1'b1;
  end

  assign dut_clk = clk & clk_on;

  // ===========================================================================
  // Time base
  // ===========================================================================

  // 2.083 ns per cycle: 2 ns and a carry of 83 ps per cycle into whole ns
  logic [TIME_W-1:0] now_q;
  logic [9:0]        frac_q;

  always_ff @(posedge clk) begin
    if (now_load) begin
      now_q  <= now_start;
      frac_q <= '0;
    end else if (frac_q >= 10'd917) begin
      now_q  <= now_q + 3;
      frac_q <= frac_q - 10'd917;
    end else begin
      now_q  <= now_q + 2;
      frac_q <= frac_q + 10'd83;
    end
  end

  assign now = now_q;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  global_cfg_t   cfg;
  free_t         free_event;
  egress_count_t cnt_event;

  always_comb begin
    cfg                = '0;
    cfg.buf_base       = buf_base;
    cfg.egress_latency = egress_latency;
  end

  sps_egress u_dut (
    .clk_i           (dut_clk),
    .rst_ni          (rst_n),
    .now_i           (now_q),
    .cfg_i           (cfg),
    .param_valid_i   (param_valid),
    .param_flow_i    (param_flow),
    .param_i         (flow_params_t'(param)),
    .depart_valid_i  (depart_valid),
    .depart_i        (depart_t'(depart)),
    .depart_ready_o  (depart_ready),
    .m_axi_arid_o    (m_axi_arid),
    .m_axi_araddr_o  (m_axi_araddr),
    .m_axi_arlen_o   (m_axi_arlen),
    .m_axi_arsize_o  (m_axi_arsize),
    .m_axi_arburst_o (m_axi_arburst),
    .m_axi_arlock_o  (m_axi_arlock),
    .m_axi_arcache_o (m_axi_arcache),
    .m_axi_arprot_o  (m_axi_arprot),
    .m_axi_arvalid_o (m_axi_arvalid),
    .m_axi_arready_i (m_axi_arready),
    .m_axi_rid_i     (m_axi_rid),
    .m_axi_rdata_i   (m_axi_rdata),
    .m_axi_rresp_i   (m_axi_rresp),
    .m_axi_rlast_i   (m_axi_rlast),
    .m_axi_rvalid_i  (m_axi_rvalid),
    .m_axi_rready_o  (m_axi_rready),
    .tx_tdata_o      (tx_tdata),
    .tx_tkeep_o      (tx_tkeep),
    .tx_tlast_o      (tx_tlast),
    .tx_tvalid_o     (tx_tvalid),
    .tx_tready_i     (tx_tready),
    .free_valid_o    (free_valid),
    .free_o          (free_event),
    .free_ready_i    (free_ready),
    .cnt_valid_o     (cnt_valid),
    .cnt_o           (cnt_event),
    .read_error_o    (read_error)
  );

  assign free = free_event;
  assign cnt  = cnt_event;

endmodule
