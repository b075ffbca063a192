// =============================================================================
// sps_ptp_gate_tb.sv : PTP core from reset, registers and two frames
// =============================================================================

`timescale 1ns / 1ps

module sps_ptp_gate_tb;

  import sps_ptp_pkg::*;
  import sps_ptp_reg_pkg::*;

  localparam int unsigned PORTS          = 4;
  localparam int unsigned RESET_CYCLES   = 8;
  localparam int unsigned CHECKED_CYCLES = 64;
  localparam int unsigned ACCESS_TIMEOUT = 64;
  localparam int unsigned FRAME_TIMEOUT  = 400;
  localparam int unsigned RUN_TIMEOUT    = 20_000;

  // Frames under test
  localparam int unsigned RX_PORT        = 0;
  localparam int unsigned TX_PORT        = 1;
  localparam logic [47:0] PTP_MAC        = 48'h011B_1900_0000;
  localparam logic [47:0] SOURCE_MAC     = 48'h0200_0000_0100;
  localparam logic [7:0]  DOMAIN         = 8'd24;
  localparam logic [63:0] CLOCK_ID       = 64'h0011_22FF_FE33_4455;
  localparam logic [15:0] PORT_NUMBER    = 16'd3;
  localparam logic [15:0] RX_SEQ_ID      = 16'd517;
  localparam logic [15:0] TX_SEQ_ID      = 16'd518;

  // A stamp is the time of the frame's first beat at the port, plus the
  // pipeline of the port and the correction, which is zero here
  localparam int unsigned STAMP_WINDOW   = 50;

  typedef logic [7:0] byte_queue_t[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.0415 clk = ~clk;

  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [PORTS*DATA_W-1:0] rx_tdata = '0;
  logic [PORTS*KEEP_W-1:0] rx_tkeep = '0;
  logic [PORTS-1:0]        rx_tlast = '0;
  logic [PORTS-1:0]        rx_tvalid = '0;

  logic [PORTS*DATA_W-1:0] tx_in_tdata = '0;
  logic [PORTS*KEEP_W-1:0] tx_in_tkeep = '0;
  logic [PORTS-1:0]        tx_in_tlast = '0;
  logic [PORTS-1:0]        tx_in_tvalid = '0;
  logic [PORTS-1:0]        tx_in_tready;

  logic [PORTS*DATA_W-1:0] tx_out_tdata;
  logic [PORTS*KEEP_W-1:0] tx_out_tkeep;
  logic [PORTS-1:0]        tx_out_tlast;
  logic [PORTS-1:0]        tx_out_tuser;
  logic [PORTS-1:0]        tx_out_tvalid;

  logic                    pps;
  logic                    perout;
  logic [SEC_W+NS_W-1:0]   ptp_time;
  logic                    ptp_step;
  logic [SYS_OUT_W-1:0]    sys_time;

  logic [15:0]             axil_awaddr = '0;
  logic                    axil_awvalid = 1'b0;
  logic                    axil_awready;
  logic [31:0]             axil_wdata = '0;
  logic                    axil_wvalid = 1'b0;
  logic                    axil_wready;
  logic [1:0]              axil_bresp;
  logic                    axil_bvalid;
  logic [15:0]             axil_araddr = '0;
  logic                    axil_arvalid = 1'b0;
  logic                    axil_arready;
  logic [31:0]             axil_rdata;
  logic [1:0]              axil_rresp;
  logic                    axil_rvalid;
  logic                    irq;

  sps_ptp_top u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .rx_axis_tdata_i     (rx_tdata),
      .rx_axis_tkeep_i     (rx_tkeep),
      .rx_axis_tlast_i     (rx_tlast),
      .rx_axis_tuser_i     ('0),
      .rx_axis_tvalid_i    (rx_tvalid),
      .tx_in_axis_tdata_i  (tx_in_tdata),
      .tx_in_axis_tkeep_i  (tx_in_tkeep),
      .tx_in_axis_tlast_i  (tx_in_tlast),
      .tx_in_axis_tuser_i  ('0),
      .tx_in_axis_tvalid_i (tx_in_tvalid),
      .tx_in_axis_tready_o (tx_in_tready),
      .tx_out_axis_tdata_o (tx_out_tdata),
      .tx_out_axis_tkeep_o (tx_out_tkeep),
      .tx_out_axis_tlast_o (tx_out_tlast),
      .tx_out_axis_tuser_o (tx_out_tuser),
      .tx_out_axis_tvalid_o(tx_out_tvalid),
      .tx_out_axis_tready_i('1),
      .ext_event_i         ('0),
      .pps_o               (pps),
      .perout_o            (perout),
      .ptp_time_o          (ptp_time),
      .ptp_step_o          (ptp_step),
      .sys_time_o          (sys_time),
      .s_axil_awaddr_i     (axil_awaddr),
      .s_axil_awprot_i     (3'd0),
      .s_axil_awvalid_i    (axil_awvalid),
      .s_axil_awready_o    (axil_awready),
      .s_axil_wdata_i      (axil_wdata),
      .s_axil_wstrb_i      (4'hF),
      .s_axil_wvalid_i     (axil_wvalid),
      .s_axil_wready_o     (axil_wready),
      .s_axil_bresp_o      (axil_bresp),
      .s_axil_bvalid_o     (axil_bvalid),
      .s_axil_bready_i     (1'b1),
      .s_axil_araddr_i     (axil_araddr),
      .s_axil_arprot_i     (3'd0),
      .s_axil_arvalid_i    (axil_arvalid),
      .s_axil_arready_o    (axil_arready),
      .s_axil_rdata_o      (axil_rdata),
      .s_axil_rresp_o      (axil_rresp),
      .s_axil_rvalid_o     (axil_rvalid),
      .s_axil_rready_i     (1'b1),
      .irq_o               (irq)
  );

  // ===========================================================================
  // Error count
  // ===========================================================================

  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 40) $display("cycle %0d: %s", cycle, message);
  endfunction

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  logic [4*PORTS+13:0] controls;
  bit                  in_reset = 1'b1;
  int unsigned         unknown_cycles = 0;

  assign controls = {
    tx_in_tready,
    tx_out_tvalid,
    tx_out_tlast & tx_out_tvalid,
    tx_out_tuser & tx_out_tvalid,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_bresp & {2{axil_bvalid}},
    axil_arready,
    axil_rvalid,
    axil_rresp & {2{axil_rvalid}},
    pps,
    perout,
    ptp_step,
    irq
  };

  // Inputs change and outputs are sampled at the falling edge, half a
  // period away from the edge at which the design moves. Sampling waits
  // 0.1 ns so that paths from the inputs have settled.
  always @(negedge clk) begin
    #0.1;
    if ($isunknown(controls)) begin
      unknown_cycles++;
      if (unknown_cycles <= 10) begin
        $display("cycle %0d (%s): control outputs %b", cycle, in_reset ? "reset" : "running",
                 controls);
      end
    end
  end

  // ===========================================================================
  // Frames
  // ===========================================================================

  function automatic void put16(ref byte_queue_t data, input logic [15:0] value);
    data.push_back(value[15:8]);
    data.push_back(value[7:0]);
  endfunction

  function automatic void put32(ref byte_queue_t data, input logic [31:0] value);
    put16(data, value[31:16]);
    put16(data, value[15:0]);
  endfunction

  function automatic void put48(ref byte_queue_t data, input logic [47:0] value);
    put16(data, value[47:32]);
    put32(data, value[31:0]);
  endfunction

  // Two-step Sync over Ethernet, padded to 60 bytes
  function automatic byte_queue_t sync_frame(input logic [15:0] seq_id);
    byte_queue_t data;
    put48(data, PTP_MAC);
    put48(data, SOURCE_MAC);
    put16(data, ETHERTYPE_PTP);

    data.push_back({4'h0, MSG_SYNC});
    data.push_back({4'h0, PTP_VERSION});
    put16(data, 16'd44);
    data.push_back(DOMAIN);
    data.push_back(8'h00);
    put16(data, 16'h0200);
    put32(data, 32'd0);
    put32(data, 32'd0);
    put32(data, 32'd0);
    put32(data, CLOCK_ID[63:32]);
    put32(data, CLOCK_ID[31:0]);
    put16(data, PORT_NUMBER);
    put16(data, seq_id);
    data.push_back(8'h00);
    data.push_back(8'h00);
    put48(data, 48'd0);
    put32(data, 32'd0);

    while (data.size() < 60) data.push_back(8'h00);
    return data;
  endfunction

  // Not PTP (EtherType 0x88B5), to end the frame that reset may have cut
  function automatic byte_queue_t filler_frame();
    byte_queue_t data;
    put48(data, 48'hFFFF_FFFF_FFFF);
    put48(data, SOURCE_MAC);
    put16(data, 16'h88B5);
    while (data.size() < 64) data.push_back(8'(data.size()));
    return data;
  endfunction

  // ===========================================================================
  // Streams
  // ===========================================================================

  // First beat of each frame on a receive tap, by the time it was offered
  logic [SEC_W+NS_W-1:0] rx_first_time;

  task automatic send_rx(input int unsigned port, input byte_queue_t data);
    int unsigned beats = (data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      rx_tdata[port*DATA_W+:DATA_W] = '0;
      rx_tkeep[port*KEEP_W+:KEEP_W] = '0;
      for (int unsigned lane = 0; lane < BEAT_BYTES && BEAT_BYTES * beat + lane < data.size(); lane++) begin
        rx_tdata[port*DATA_W+8*lane+:8] = data[BEAT_BYTES*beat+lane];
        rx_tkeep[port*KEEP_W+lane] = 1'b1;
      end
      rx_tlast[port]  = beat + 1 == beats;
      rx_tvalid[port] = 1'b1;
      if (beat == 0) rx_first_time = ptp_time;
    end
    @(negedge clk);
    rx_tvalid[port] = 1'b0;
    rx_tlast[port]  = 1'b0;
  endtask

  task automatic send_tx(input int unsigned port, input byte_queue_t data);
    int unsigned beats = (data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    int unsigned waited = 0;
    bit          accepted;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      tx_in_tdata[port*DATA_W+:DATA_W] = '0;
      tx_in_tkeep[port*KEEP_W+:KEEP_W] = '0;
      for (int unsigned lane = 0; lane < BEAT_BYTES && BEAT_BYTES * beat + lane < data.size(); lane++) begin
        tx_in_tdata[port*DATA_W+8*lane+:8] = data[BEAT_BYTES*beat+lane];
        tx_in_tkeep[port*KEEP_W+lane] = 1'b1;
      end
      tx_in_tlast[port]  = beat + 1 == beats;
      tx_in_tvalid[port] = 1'b1;
      do begin
        #0.1 accepted = tx_in_tready[port] === 1'b1;
        if (!accepted) @(negedge clk);
        waited++;
      end while (!accepted && waited < FRAME_TIMEOUT);
      if (!accepted) fail($sformatf("transmit input %0d not ready", port));
    end
    @(negedge clk);
    tx_in_tvalid[port] = 1'b0;
    tx_in_tlast[port]  = 1'b0;
  endtask

  // Frames leaving each transmit path, with their error flag and the time
  // of their first beat
  byte_queue_t           tx_received[PORTS][$];
  bit                    tx_errored[PORTS][$];
  logic [SEC_W+NS_W-1:0] tx_first_time[PORTS];
  byte_queue_t           tx_bytes[PORTS];
  bit                    tx_open[PORTS];

  initial foreach (tx_open[port]) tx_open[port] = 1'b0;

  always @(negedge clk) begin
    int unsigned kept;
    #0.1;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (tx_out_tvalid[port] === 1'b1) begin
        if (!tx_open[port]) tx_first_time[port] = ptp_time;
        kept = 0;
        while (kept < BEAT_BYTES && tx_out_tkeep[port*KEEP_W+kept] === 1'b1) kept++;
        if (tx_out_tlast[port] !== 1'b1 && kept != BEAT_BYTES) fail("transmit beat short before the last");
        for (int unsigned lane = 0; lane < kept; lane++) begin
          tx_bytes[port].push_back(tx_out_tdata[port*DATA_W+8*lane+:8]);
        end
        tx_open[port] = tx_out_tlast[port] !== 1'b1;
        if (!tx_open[port]) begin
          tx_received[port].push_back(tx_bytes[port]);
          tx_errored[port].push_back(tx_out_tuser[port] === 1'b1);
          tx_bytes[port].delete();
        end
      end
    end
  end

  // ===========================================================================
  // Control port
  // ===========================================================================

  task automatic read_register(input logic [15:0] address, output logic [31:0] data,
                               output logic [1:0] response, output bit timed_out);
    int unsigned waited = 0;
    bit          accepted;
    @(negedge clk);
    axil_araddr  = address;
    axil_arvalid = 1'b1;
    do begin
      #0.1 accepted = axil_arready === 1'b1;
      @(negedge clk);
      waited++;
    end while (!accepted && waited < ACCESS_TIMEOUT);
    axil_arvalid = 1'b0;
    while (axil_rvalid !== 1'b1 && waited < ACCESS_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    data      = axil_rdata;
    response  = axil_rresp;
    timed_out = waited >= ACCESS_TIMEOUT;
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data,
                                output logic [1:0] response, output bit timed_out);
    int unsigned waited = 0;
    bit          address_taken = 1'b0;
    bit          data_taken = 1'b0;
    bit          answered;
    @(negedge clk);
    axil_awaddr  = address;
    axil_awvalid = 1'b1;
    axil_wdata   = data;
    axil_wvalid  = 1'b1;
    do begin
      #0.1;
      if (axil_awvalid && axil_awready === 1'b1) address_taken = 1'b1;
      if (axil_wvalid && axil_wready === 1'b1) data_taken = 1'b1;
      @(negedge clk);
      waited++;
      if (address_taken) axil_awvalid = 1'b0;
      if (data_taken) axil_wvalid = 1'b0;
    end while (!(address_taken && data_taken) && waited < ACCESS_TIMEOUT);
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
    do begin
      #0.1 answered = axil_bvalid === 1'b1;
      response = axil_bresp;
      @(negedge clk);
      waited++;
    end while (!answered && waited < ACCESS_TIMEOUT);
    timed_out = waited >= ACCESS_TIMEOUT;
  endtask

  task automatic get(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] response;
    bit         timed_out;
    read_register(address, data, response, timed_out);
    if (timed_out || response !== 2'b00 || $isunknown(data)) begin
      fail($sformatf("read of %h: %h, response %b%s", address, data, response,
                     timed_out ? ", timed out" : ""));
    end
  endtask

  task automatic set(input logic [15:0] address, input logic [31:0] data);
    logic [1:0] response;
    bit         timed_out;
    write_register(address, data, response, timed_out);
    if (timed_out || response !== 2'b00) begin
      fail($sformatf("write of %h to %h: response %b%s", data, address, response,
                     timed_out ? ", timed out" : ""));
    end
  endtask

  task automatic expect_register(input string name, input logic [15:0] address,
                                 input logic [31:0] expected);
    logic [31:0] data;
    get(address, data);
    if (data !== expected) fail($sformatf("%s: %h, expected %h", name, data, expected));
  endtask

  // ===========================================================================
  // Records
  // ===========================================================================

  task automatic check_record(input string name, input ptp_source_e source,
                              input int unsigned port, input logic [15:0] seq_id,
                              input logic [SEC_W+NS_W-1:0] first_time);
    logic [31:0]       words[RECORD_WORDS];
    logic [79:0]       source_port;
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [NS_W-1:0]   first_ns;
    logic [SEC_W-1:0]  first_sec;

    for (int unsigned index = 0; index < RECORD_WORDS; index++) get(PREG_RECORD_WORD0 + 4 * index, words[index]);
    if (words[0][RECORD_VALID] !== 1'b1) begin
      fail($sformatf("%s record missing, word 0 %h", name, words[0]));
      return;
    end

    if (words[0][RECORD_SOURCE_LSB+:2] != source || words[0][RECORD_INDEX_LSB+:3] != port
        || words[0][RECORD_DOMAIN_LSB+:8] != DOMAIN || words[0][RECORD_MSG_TYPE_LSB+:4] != MSG_SYNC) begin
      fail($sformatf("%s record word 0 %h", name, words[0]));
    end
    if (words[1][RECORD_SEQ_ID_LSB+:16] != seq_id) fail($sformatf("%s record word 1 %h", name, words[1]));

    source_port = {words[2], words[3], words[1][RECORD_PORT_NUMBER_LSB+:16]};
    if (source_port != {CLOCK_ID, PORT_NUMBER}) begin
      fail($sformatf("%s record source port %h", name, source_port));
    end

    // The clock starts at zero and wraps no second within the run
    sec       = {words[4][15:0], words[5]};
    ns        = words[6][NS_W-1:0];
    first_sec = first_time[NS_W+:SEC_W];
    first_ns  = first_time[NS_W-1:0];
    if ($isunknown({sec, ns, words[7]}) || sec != first_sec || ns < first_ns
        || ns > first_ns + STAMP_WINDOW) begin
      fail($sformatf("%s stamp %0d s %0d ns, first beat at %0d s %0d ns", name, sec, ns, first_sec,
                     first_ns));
    end
    $display("cycle %0d: %s record of port %0d, sequence %0d, stamp %0d ns, first beat at %0d ns",
             cycle, name, port, seq_id, ns, first_ns);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    #(RUN_TIMEOUT * 2.083);
    $error("run timed out at cycle %0d", cycle);
    $finish;
  end

  initial begin
    logic [31:0] data;
    logic [ 1:0] response;
    bit          timed_out;
    byte_queue_t rx_frame;
    byte_queue_t tx_frame;
    int unsigned waited;
    int unsigned expected;
    byte_queue_t abort_frame;

    rx_frame    = sync_frame(RX_SEQ_ID);
    tx_frame    = sync_frame(TX_SEQ_ID);
    abort_frame = '{8'h00};

    // Reset from unknown state
    repeat (RESET_CYCLES) @(negedge clk);
    @(posedge clk);
    #0.2 rst_n = 1'b1;
    repeat (3) @(posedge clk);
    in_reset = 1'b0;
    repeat (CHECKED_CYCLES) @(negedge clk);
    if (unknown_cycles != 0) fail($sformatf("control outputs unknown in %0d cycles", unknown_cycles));

    // Identification and reset values
    expect_register("ID", PREG_ID, 32'h5054_5031);
    expect_register("VERSION", PREG_VERSION, 32'h0001_0000);
    expect_register("CONFIG", PREG_CONFIG, 32'd4);
    expect_register("IRQ_STATUS", PREG_IRQ_STATUS, 32'd0);
    expect_register("NOMINAL_INC_HI", PREG_NOMINAL_INC_HI, 32'h0000_0002);
    expect_register("NOMINAL_INC_LO", PREG_NOMINAL_INC_LO, 32'h1555_5555);
    expect_register("FREQ_MAX", PREG_FREQ_MAX, 32'h0100_0000);
    expect_register("PPS_WIDTH", PREG_PPS_WIDTH, 32'd48_000);
    expect_register("SERVO_KP", PREG_SERVO_KP, 32'd25_655);
    expect_register("SERVO_SHIFT", PREG_SERVO_SHIFT, 32'h0000_0218);
    expect_register("HOLDOVER_TIMEOUT", PREG_HOLDOVER_TIMEOUT, 32'd1_953_125);
    expect_register("SERVO_STATUS", PREG_SERVO_STATUS, 32'd0);
    expect_register("RECORD_STATUS", PREG_RECORD_STATUS, 32'd0);
    expect_register("RECORD_WORD0", PREG_RECORD_WORD0, 32'd0);
    for (int unsigned port = 0; port < PORTS; port++) begin
      expect_register($sformatf("PORT_CTRL %0d", port), PREG_PORT_BASE + PREG_PORT_STRIDE * port, 32'd0);
    end

    // An unmapped address answers SLVERR with zero data
    read_register(16'h000C, data, response, timed_out);
    if (timed_out || response !== 2'b10 || data !== 32'd0) begin
      fail($sformatf("read of 000C: %h, response %b%s", data, response, timed_out ? ", timed out" : ""));
    end
    $display("cycle %0d: identification and reset values read", cycle);

    // Both ports on Ethernet, then a frame to end what reset left open
    set(PREG_PORT_BASE + PREG_PORT_STRIDE * RX_PORT,
        (1 << PORT_CTRL_RX_ENABLE) | (1 << PORT_CTRL_TX_ENABLE) | (1 << PORT_CTRL_ETHERNET));
    set(PREG_PORT_BASE + PREG_PORT_STRIDE * TX_PORT,
        (1 << PORT_CTRL_RX_ENABLE) | (1 << PORT_CTRL_TX_ENABLE) | (1 << PORT_CTRL_ETHERNET));
    fork
      send_rx(RX_PORT, filler_frame());
      send_tx(TX_PORT, filler_frame());
    join
    repeat (32) @(negedge clk);

    // One Sync on the receive tap, then one on the transmit path
    send_rx(RX_PORT, rx_frame);
    repeat (16) @(negedge clk);
    send_tx(TX_PORT, tx_frame);

    waited = 0;
    while (tx_received[TX_PORT].size() < 2 && waited < FRAME_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    repeat (32) @(negedge clk);

    // Each transmit path starts with its abort beat, a one-byte errored
    // frame, and drops the filler as the frame that reset may have cut. The
    // Sync leaves unchanged.
    for (int unsigned port = 0; port < PORTS; port++) begin
      expected = port == TX_PORT ? 2 : 1;
      if (tx_received[port].size() != expected) begin
        fail($sformatf("%0d frames left transmit path %0d, expected %0d", tx_received[port].size(),
                       port, expected));
        continue;
      end
      if (tx_received[port][0] != abort_frame || !tx_errored[port][0]) begin
        fail($sformatf("transmit path %0d started with %0d bytes, error %b", port,
                       tx_received[port][0].size(), tx_errored[port][0]));
      end
      if (port == TX_PORT && (tx_received[port][1] != tx_frame || tx_errored[port][1])) begin
        fail("Sync changed on the transmit path");
      end
    end

    // Records, receive first
    expect_register("RECORD_STATUS", PREG_RECORD_STATUS, 32'd2);
    check_record("receive", SRC_RX, RX_PORT, RX_SEQ_ID, rx_first_time);
    check_record("transmit", SRC_TX, TX_PORT, TX_SEQ_ID, tx_first_time[TX_PORT]);
    expect_register("RECORD_STATUS", PREG_RECORD_STATUS, 32'd0);

    // Port counters
    expect_register("RX_EVENT", PREG_COUNTER_BASE + PORT_COUNTER_STRIDE * RX_PORT + 4 * PCNT_RX_EVENT, 32'd1);
    expect_register("TX_EVENT", PREG_COUNTER_BASE + PORT_COUNTER_STRIDE * TX_PORT + 4 * PCNT_TX_EVENT, 32'd1);
    expect_register("TX_RESET_DROP",
                    PREG_COUNTER_BASE + PORT_COUNTER_STRIDE * TX_PORT + 4 * PCNT_TX_RESET_DROP, 32'd1);

    if (unknown_cycles != 0) fail($sformatf("control outputs unknown in %0d cycles", unknown_cycles));
    if (errors != 0) begin
      $error("%0d errors, control outputs unknown in %0d cycles", errors, unknown_cycles);
    end else begin
      $display("passed: control outputs known from reset to cycle %0d, registers read, one Sync recorded on receive tap %0d and one on transmit path %0d",
               cycle, RX_PORT, TX_PORT);
    end
    $finish;
  end

endmodule
