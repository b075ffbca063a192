// =============================================================================
// sps_axil_slave.sv : AXI4-Lite slave to register strobes
// =============================================================================

module sps_axil_slave #(
  parameter int unsigned ADDR_W = 16,
  parameter int unsigned DATA_W = 32,
  localparam int unsigned STRB_W = DATA_W / 8
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // AXI4-Lite
  input  logic [ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [2:0]        s_axil_awprot_i,
  input  logic              s_axil_awvalid_i,
  output logic              s_axil_awready_o,
  input  logic [DATA_W-1:0] s_axil_wdata_i,
  input  logic [STRB_W-1:0] s_axil_wstrb_i,
  input  logic              s_axil_wvalid_i,
  output logic              s_axil_wready_o,
  output logic [1:0]        s_axil_bresp_o,
  output logic              s_axil_bvalid_o,
  input  logic              s_axil_bready_i,
  input  logic [ADDR_W-1:0] s_axil_araddr_i,
  input  logic [2:0]        s_axil_arprot_i,
  input  logic              s_axil_arvalid_i,
  output logic              s_axil_arready_o,
  output logic [DATA_W-1:0] s_axil_rdata_o,
  output logic [1:0]        s_axil_rresp_o,
  output logic              s_axil_rvalid_o,
  input  logic              s_axil_rready_i,

  // Register strobes
  output logic              reg_wr_o,
  output logic [ADDR_W-1:2] reg_wr_addr_o,
  output logic [DATA_W-1:0] reg_wr_data_o,
  output logic [STRB_W-1:0] reg_wr_strb_o,
  input  logic              reg_wr_error_i,
  output logic              reg_rd_o,
  output logic [ADDR_W-1:2] reg_rd_addr_o,
  input  logic [DATA_W-1:0] reg_rd_data_i,
  input  logic              reg_rd_error_i
);

  `include "sps_assert.svh"

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Protection is not checked and registers are word aligned
  logic unused_request_bits;

  assign unused_request_bits = ^{s_axil_awprot_i, s_axil_arprot_i, s_axil_awaddr_i[1:0],
                                 s_axil_araddr_i[1:0]};

  // ===========================================================================
  // Write channels
  // ===========================================================================

  logic              aw_full_q;
  logic [ADDR_W-1:2] aw_addr_q;
  logic              w_full_q;
  logic [DATA_W-1:0] w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic              b_valid_q;
  logic [1:0]        b_resp_q;
  logic              aw_take;
  logic              w_take;
  logic              b_done;

  // The synchronized reset gates the ready outputs, so nothing is taken
  // during reset and a request is taken in the first cycle after it. The
  // handshakes below leave the reset out because the flops they load are
  // held in reset anyway, and that keeps the reset net off every data input.
  assign s_axil_awready_o = rst_ni && !aw_full_q;
  assign s_axil_wready_o  = rst_ni && !w_full_q;
  assign aw_take          = s_axil_awvalid_i && !aw_full_q;
  assign w_take           = s_axil_wvalid_i && !w_full_q;
  assign b_done           = b_valid_q && s_axil_bready_i;
  assign reg_wr_o         = aw_full_q && w_full_q && !b_valid_q;
  assign reg_wr_addr_o    = aw_addr_q;
  assign reg_wr_data_o    = w_data_q;
  assign reg_wr_strb_o    = w_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i[ADDR_W-1:2];
      end
      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      if (reg_wr_o) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= reg_wr_error_i ? RESP_SLVERR : RESP_OKAY;
      end

      // Both channels stay full until the response is taken, which keeps
      // exactly one write in flight.
      if (b_done) begin
        b_valid_q <= 1'b0;
        aw_full_q <= 1'b0;
        w_full_q  <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o  = b_resp_q;

  // ===========================================================================
  // Read channels
  // ===========================================================================

  logic              ar_full_q;
  logic [ADDR_W-1:2] ar_addr_q;
  logic              r_valid_q;
  logic [DATA_W-1:0] r_data_q;
  logic [1:0]        r_resp_q;
  logic              ar_take;
  logic              r_done;
  logic              reg_rd;

  // A read waits for a write executed in the same cycle, so it returns the
  // written value
  assign s_axil_arready_o = rst_ni && !ar_full_q;
  assign ar_take          = s_axil_arvalid_i && !ar_full_q;
  assign r_done           = r_valid_q && s_axil_rready_i;
  assign reg_rd           = ar_full_q && !r_valid_q && !reg_wr_o;
  assign reg_rd_o         = reg_rd;
  assign reg_rd_addr_o    = ar_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i[ADDR_W-1:2];
      end
      if (reg_rd) begin
        r_valid_q <= 1'b1;
        r_data_q  <= reg_rd_error_i ? '0 : reg_rd_data_i;
        r_resp_q  <= reg_rd_error_i ? RESP_SLVERR : RESP_OKAY;
      end
      if (r_done) begin
        r_valid_q <= 1'b0;
        ar_full_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_resp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  // Manager side
  `SPS_ASSERT_HANDSHAKE(a_axil_aw, s_axil_awvalid_i, s_axil_awready_o,
                        {s_axil_awaddr_i, s_axil_awprot_i})
  `SPS_ASSERT_HANDSHAKE(a_axil_w, s_axil_wvalid_i, s_axil_wready_o,
                        {s_axil_wdata_i, s_axil_wstrb_i})
  `SPS_ASSERT_HANDSHAKE(a_axil_ar, s_axil_arvalid_i, s_axil_arready_o,
                        {s_axil_araddr_i, s_axil_arprot_i})

  // Subordinate side
  `SPS_ASSERT_HANDSHAKE(a_axil_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `SPS_ASSERT_HANDSHAKE(a_axil_r, s_axil_rvalid_o, s_axil_rready_i,
                        {s_axil_rdata_o, s_axil_rresp_o})
  `SPS_ASSERT_KNOWN(a_axil_known, {s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o,
                                   s_axil_arready_o, s_axil_rvalid_o})

  // One transaction per direction
  `SPS_ASSERT(a_axil_one_write, s_axil_bvalid_o |-> !s_axil_awready_o && !s_axil_wready_o)
  `SPS_ASSERT(a_axil_one_read, s_axil_rvalid_o |-> !s_axil_arready_o)
  `SPS_ASSERT(a_axil_wr_once, reg_wr_o |=> !reg_wr_o)
  `SPS_ASSERT(a_axil_rd_once, reg_rd |=> !reg_rd)
  `SPS_ASSERT(a_axil_write_first, !(reg_wr_o && reg_rd))
  `SPS_ASSERT(a_axil_slverr_zero, s_axil_rvalid_o && s_axil_rresp_o == RESP_SLVERR
                                  |-> s_axil_rdata_o == '0)

  `SPS_COVER(c_axil_aw_w_together, aw_take && w_take)
  `SPS_COVER(c_axil_w_first, w_take && !aw_full_q && !aw_take)
  `SPS_COVER(c_axil_b_stall, s_axil_bvalid_o && !s_axil_bready_i)
  `SPS_COVER(c_axil_read_waits, ar_full_q && !r_valid_q && reg_wr_o)

  // verilog_format: on

endmodule
