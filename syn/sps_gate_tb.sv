// =============================================================================
// sps_gate_tb.sv : reset and register reads on the netlist
// =============================================================================

`timescale 1ns / 1ps

module sps_gate_tb;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECKED_CYCLES = 64;
  localparam int unsigned MAX_REGISTERS = 256;
  localparam int unsigned READ_TIMEOUT = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.0415 clk = ~clk;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [511:0] tx_tdata;
  logic [ 63:0] tx_tkeep;
  logic         tx_tlast;
  logic         tx_tvalid;
  logic [  3:0] awid;
  logic [ 47:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 47:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         rready;
  logic         axil_awready;
  logic         axil_wready;
  logic [  1:0] axil_bresp;
  logic         axil_bvalid;
  logic         axil_arready;
  logic [ 31:0] axil_rdata;
  logic [  1:0] axil_rresp;
  logic         axil_rvalid;
  logic         irq;

  logic [ 15:0] read_addr = '0;
  logic         read_valid = 1'b0;

  sps_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sys_time_i       (64'd0),
      .rx0_axis_tdata_i ('0),
      .rx0_axis_tkeep_i ('0),
      .rx0_axis_tlast_i (1'b0),
      .rx0_axis_tuser_i (1'b0),
      .rx0_axis_tvalid_i(1'b0),
      .rx1_axis_tdata_i ('0),
      .rx1_axis_tkeep_i ('0),
      .rx1_axis_tlast_i (1'b0),
      .rx1_axis_tuser_i (1'b0),
      .rx1_axis_tvalid_i(1'b0),
      .tx_axis_tdata_o  (tx_tdata),
      .tx_axis_tkeep_o  (tx_tkeep),
      .tx_axis_tlast_o  (tx_tlast),
      .tx_axis_tvalid_o (tx_tvalid),
      .tx_axis_tready_i (1'b1),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awlock_o   (awlock),
      .m_axi_awcache_o  (awcache),
      .m_axi_awprot_o   (awprot),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (1'b0),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (1'b0),
      .m_axi_bid_i      (4'd0),
      .m_axi_bresp_i    (2'd0),
      .m_axi_bvalid_i   (1'b0),
      .m_axi_bready_o   (bready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arlock_o   (arlock),
      .m_axi_arcache_o  (arcache),
      .m_axi_arprot_o   (arprot),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (1'b0),
      .m_axi_rid_i      (4'd0),
      .m_axi_rdata_i    ('0),
      .m_axi_rresp_i    (2'd0),
      .m_axi_rlast_i    (1'b0),
      .m_axi_rvalid_i   (1'b0),
      .m_axi_rready_o   (rready),
      .s_axil_awaddr_i  (16'd0),
      .s_axil_awprot_i  (3'd0),
      .s_axil_awvalid_i (1'b0),
      .s_axil_awready_o (axil_awready),
      .s_axil_wdata_i   (32'd0),
      .s_axil_wstrb_i   (4'd0),
      .s_axil_wvalid_i  (1'b0),
      .s_axil_wready_o  (axil_wready),
      .s_axil_bresp_o   (axil_bresp),
      .s_axil_bvalid_o  (axil_bvalid),
      .s_axil_bready_i  (1'b1),
      .s_axil_araddr_i  (read_addr),
      .s_axil_arprot_i  (3'd0),
      .s_axil_arvalid_i (read_valid),
      .s_axil_arready_o (axil_arready),
      .s_axil_rdata_o   (axil_rdata),
      .s_axil_rresp_o   (axil_rresp),
      .s_axil_rvalid_o  (axil_rvalid),
      .s_axil_rready_i  (1'b1),
      .irq_o            (irq)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [12:0] controls;

  assign controls = {
    tx_tvalid,
    awvalid,
    wvalid,
    bready,
    arvalid,
    rready,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    irq,
    tx_tlast & tx_tvalid
  };

  int unsigned        unknown_cycles = 0;
  int unsigned        register_errors = 0;

  // Expected reset values from the model, {address, value} per line
  logic        [47:0] expected            [MAX_REGISTERS];
  string              expected_file;

  task automatic check_controls(input string phase, input int unsigned cycle);
    if ($isunknown(controls)) begin
      unknown_cycles++;
      $display("%s cycle %0d: control outputs %b", phase, cycle, controls);
    end
  endtask

  // Inputs change and outputs are sampled at the falling edge, half a
  // period away from the edge at which the netlist moves.
  task automatic read_register(input logic [15:0] address, output logic [31:0] data,
                               output logic [1:0] response, output bit timed_out);
    int unsigned waited = 0;
    bit          accepted;

    @(negedge clk);
    read_addr  = address;
    read_valid = 1'b1;
    do begin
      #0.1 accepted = axil_arready === 1'b1;
      @(negedge clk);
      waited++;
    end while (!accepted && waited < READ_TIMEOUT);
    read_valid = 1'b0;

    while (axil_rvalid !== 1'b1 && waited < READ_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    data      = axil_rdata;
    response  = axil_rresp;
    timed_out = waited >= READ_TIMEOUT;
    @(negedge clk);
  endtask

  initial begin
    logic        [31:0] data;
    logic        [ 1:0] response;
    bit                 timed_out;
    int unsigned        registers;

    registers = 0;
    foreach (expected[index]) expected[index] = 'x;
    if (!$value$plusargs("registers=%s", expected_file)) begin
      $fatal(1, "no +registers=FILE given");
    end
    $readmemh(expected_file, expected);

    // Reset from unknown state
    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("reset", cycle);
    end
    @(posedge clk);
    #0.2 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CHECKED_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("after reset", cycle);
    end

    // Reset values of the registers
    @(posedge clk);
    foreach (expected[index]) begin
      if ($isunknown(expected[index])) begin
        break;
      end
      registers++;
      read_register(expected[index][47:32], data, response, timed_out);
      if (timed_out || response !== 2'b00 || data !== expected[index][31:0]) begin
        register_errors++;
        $display("register %h: read %h response %b, expected %h", expected[index][47:32], data,
                 response, expected[index][31:0]);
      end
    end

    if (unknown_cycles != 0 || register_errors != 0 || registers == 0) begin
      $error("control outputs unknown in %0d cycles, %0d of %0d registers wrong", unknown_cycles,
             register_errors, registers);
    end else begin
      $display("control outputs known in reset and %0d cycles after it, %0d registers read",
               CHECKED_CYCLES, registers);
    end
    $finish;
  end

endmodule
