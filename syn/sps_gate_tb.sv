// =============================================================================
// sps_gate_tb.sv : reset, registers and one flow end to end
// =============================================================================

`timescale 1ns / 1ps

module sps_gate_tb;

  import sps_pkg::*;
  import sps_reg_pkg::*;

  localparam int unsigned     RESET_CYCLES   = 8;
  localparam int unsigned     CHECKED_CYCLES = 64;
  localparam int unsigned     MAX_REGISTERS  = 256;
  localparam int unsigned     ACCESS_TIMEOUT = 64;
  localparam int unsigned     INIT_TIMEOUT   = 40_000;
  localparam int unsigned     DRAIN_TIMEOUT  = 40_000;
  localparam int unsigned     RUN_TIMEOUT    = 200_000;

  // System time: 1 s at reset, then 25/12 ns a cycle in 48.16 fixed point
  localparam longint unsigned SYS_START      = 64'd1_000_000_000 << 16;
  localparam longint unsigned SYS_NUM        = 64'd25 << 16;
  localparam longint unsigned SYS_DEN        = 64'd12;

  // Packet memory
  localparam logic [47:0]     BUF_BASE       = 48'h40_0000;
  localparam int unsigned     WRITE_LATENCY  = 24;
  localparam int unsigned     READ_LATENCY   = 40;

  // Flow under test
  localparam int unsigned     FLOW           = 5;
  localparam int unsigned     RING_BASE      = FLOW * 64;
  localparam int unsigned     RING_LOG2      = 6;
  localparam logic [55:0]     TICK           = 56'd100 << 40;       // 10 MHz RTP clock
  localparam int unsigned     DELAY          = 4_000;
  localparam logic [45:0]     RATE_X         = 46'h0_147A_E148;     // 0.08 ns a byte
  localparam logic [45:0]     RATE_T         = 46'h0_1999_999A;     // 0.1 ns a byte
  localparam int unsigned     TAU            = 2_000;
  localparam int unsigned     NOMINAL_LEN    = 128;
  localparam logic [2:0]      VLAN_PCP       = 3'd3;
  localparam logic [11:0]     VLAN_VID       = 12'd105;
  localparam logic [47:0]     DST_MAC        = 48'h0100_5E40_0005;
  localparam logic [47:0]     SRC_MAC        = 48'h0200_00AA_0005;
  localparam logic [31:0]     SRC_IP         = 32'h0A64_0005;
  localparam logic [31:0]     DST_IP         = 32'hEFC8_0505;
  localparam logic [15:0]     SRC_PORT       = 16'd10005;
  localparam logic [15:0]     DST_PORT       = 16'd20005;
  localparam logic [31:0]     SSRC           = 32'hC0DE_0005;
  localparam logic [5:0]      DSCP           = 6'd5;
  localparam int unsigned     EGRESS_HOLD    = 1_500;

  // Frames as the sender puts them on both legs
  localparam logic [47:0]     RX_DST_MAC     = 48'h0100_5E00_0001;
  localparam logic [47:0]     RX_SRC_MAC     = 48'h0200_0000_000A;
  localparam logic [31:0]     RX_SRC_IP      = 32'h0A01_0001;
  localparam logic [31:0]     RX_DST_IP      = 32'hEF01_0005;
  localparam logic [15:0]     RX_SRC_PORT    = 16'd5000;
  localparam logic [15:0]     RX_DST_PORT    = 16'd5014;
  localparam logic [31:0]     RX_SSRC        = 32'h0000_5005;
  localparam logic [11:0]     RX_VID         = 12'd7;
  localparam logic [7:0]      ECN            = 8'h02;

  // Frames are 300 ns apart and their timestamps 3 ticks of 100 ns, so the
  // mapped time keeps pace with arrival. More than 64 frames wrap the ring.
  localparam int unsigned     FRAMES         = 80;
  localparam int unsigned     FIRST_SEQ      = 100;
  localparam int unsigned     LEG0_LOST      = 3;
  localparam int unsigned     FRAME_GAP      = 144;
  localparam int unsigned     FRAME_TICKS    = 3;
  localparam int unsigned     LEG1_SKEW      = 24;

  typedef logic [7:0] byte_queue_t[$];

  class Frame;
    byte_queue_t data;
    int unsigned start;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.0415 clk = ~clk;

  int unsigned cycle = 0;
  logic [63:0] sys_time = SYS_START;

  always @(posedge clk) cycle <= cycle + 1;
  always @(negedge clk) sys_time <= SYS_START + longint'(cycle) * SYS_NUM / SYS_DEN;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [511:0] rx_tdata [2] = '{default: '0};
  logic [ 63:0] rx_tkeep [2] = '{default: '0};
  logic         rx_tlast [2] = '{default: 1'b0};
  logic         rx_tvalid[2] = '{default: 1'b0};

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
  logic         wready = 1'b0;
  logic         bvalid = 1'b0;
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
  logic [511:0] rdata = '0;
  logic         rlast = 1'b0;
  logic         rvalid = 1'b0;
  logic         rready;

  logic [ 15:0] axil_awaddr = '0;
  logic         axil_awvalid = 1'b0;
  logic         axil_awready;
  logic [ 31:0] axil_wdata = '0;
  logic         axil_wvalid = 1'b0;
  logic         axil_wready;
  logic [  1:0] axil_bresp;
  logic         axil_bvalid;
  logic [ 15:0] axil_araddr = '0;
  logic         axil_arvalid = 1'b0;
  logic         axil_arready;
  logic [ 31:0] axil_rdata;
  logic [  1:0] axil_rresp;
  logic         axil_rvalid;
  logic         irq;

  sps_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sys_time_i       (sys_time),
      .rx0_axis_tdata_i (rx_tdata[0]),
      .rx0_axis_tkeep_i (rx_tkeep[0]),
      .rx0_axis_tlast_i (rx_tlast[0]),
      .rx0_axis_tuser_i (1'b0),
      .rx0_axis_tvalid_i(rx_tvalid[0]),
      .rx1_axis_tdata_i (rx_tdata[1]),
      .rx1_axis_tkeep_i (rx_tkeep[1]),
      .rx1_axis_tlast_i (rx_tlast[1]),
      .rx1_axis_tuser_i (1'b0),
      .rx1_axis_tvalid_i(rx_tvalid[1]),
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
      .m_axi_awready_i  (1'b1),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready),
      .m_axi_bid_i      (4'd0),
      .m_axi_bresp_i    (2'd0),
      .m_axi_bvalid_i   (bvalid),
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
      .m_axi_arready_i  (1'b1),
      .m_axi_rid_i      (4'd0),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (2'd0),
      .m_axi_rlast_i    (rlast),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .s_axil_awaddr_i  (axil_awaddr),
      .s_axil_awprot_i  (3'd0),
      .s_axil_awvalid_i (axil_awvalid),
      .s_axil_awready_o (axil_awready),
      .s_axil_wdata_i   (axil_wdata),
      .s_axil_wstrb_i   (4'hF),
      .s_axil_wvalid_i  (axil_wvalid),
      .s_axil_wready_o  (axil_wready),
      .s_axil_bresp_o   (axil_bresp),
      .s_axil_bvalid_o  (axil_bvalid),
      .s_axil_bready_i  (1'b1),
      .s_axil_araddr_i  (axil_araddr),
      .s_axil_arprot_i  (3'd0),
      .s_axil_arvalid_i (axil_arvalid),
      .s_axil_arready_o (axil_arready),
      .s_axil_rdata_o   (axil_rdata),
      .s_axil_rresp_o   (axil_rresp),
      .s_axil_rvalid_o  (axil_rvalid),
      .s_axil_rready_i  (1'b1),
      .irq_o            (irq)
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

  logic [17:0] controls;
  bit          in_reset = 1'b1;
  int unsigned unknown_cycles = 0;

  assign controls = {
    tx_tvalid,
    tx_tlast & tx_tvalid,
    awvalid,
    wvalid,
    wlast & wvalid,
    bready,
    arvalid,
    rready,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_bresp & {2{axil_bvalid}},
    axil_arready,
    axil_rvalid,
    axil_rresp & {2{axil_rvalid}},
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
  // Packet memory
  // ===========================================================================

  logic [511:0] memory[longint unsigned];

  typedef struct {
    logic [47:0] address;
    int unsigned beats;
    int unsigned due;
  } burst_t;

  burst_t write_bursts[$];
  burst_t write_answers[$];
  burst_t read_bursts[$];
  int unsigned write_beat = 0;
  int unsigned read_beat = 0;
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;

  function automatic bit slot_in_ring(input logic [47:0] address);
    longint unsigned slot;
    if (address[10:0] != 0 || address < BUF_BASE) return 1'b0;
    slot = (address - BUF_BASE) >> 11;
    return slot >= RING_BASE && slot < RING_BASE + (1 << RING_LOG2);
  endfunction

  // Write data is refused one cycle in four, writes answer OKAY after
  // WRITE_LATENCY cycles and reads return READ_LATENCY cycles after the
  // address, in order.
  always @(negedge clk) begin
    burst_t burst;
    longint unsigned beat_address;

    wready = cycle % 4 != 3;
    bvalid = write_answers.size() != 0 && write_answers[0].due <= cycle;
    rvalid = read_bursts.size() != 0 && read_bursts[0].due <= cycle;
    rdata  = '0;
    rlast  = 1'b0;
    if (rvalid) begin
      beat_address = (read_bursts[0].address >> 6) + read_beat;
      if (memory.exists(beat_address)) rdata = memory[beat_address];
      else fail($sformatf("read of unwritten beat %h", beat_address << 6));
      rlast = read_beat + 1 == read_bursts[0].beats;
    end
    #0.1;

    if (awvalid === 1'b1) begin
      if (!slot_in_ring(awaddr) || awsize !== 3'd6 || awburst !== 2'd1 || awid !== 4'd0) begin
        fail($sformatf("write burst at %h, size %0d, burst %0d", awaddr, awsize, awburst));
      end
      burst.address = awaddr;
      burst.beats = awlen + 1;
      burst.due = 0;
      write_bursts.push_back(burst);
    end

    if (wvalid === 1'b1 && wready) begin
      if (write_bursts.size() == 0) begin
        fail("write data ahead of its address");
      end else begin
        beat_address = (write_bursts[0].address >> 6) + write_beat;
        if (!memory.exists(beat_address)) memory[beat_address] = 'x;
        for (int lane = 0; lane < 64; lane++) begin
          if (wstrb[lane]) memory[beat_address][8*lane+:8] = wdata[8*lane+:8];
        end
        write_beat++;
        if (wlast !== (write_beat == write_bursts[0].beats)) begin
          fail($sformatf("wlast %b at beat %0d of %0d", wlast, write_beat,
                         write_bursts[0].beats));
        end
        if (write_beat == write_bursts[0].beats) begin
          burst = write_bursts.pop_front();
          burst.due = cycle + WRITE_LATENCY;
          write_answers.push_back(burst);
          write_beat = 0;
        end
      end
    end

    if (bvalid && bready === 1'b1) begin
      void'(write_answers.pop_front());
      writes_done++;
    end

    if (arvalid === 1'b1) begin
      if (!slot_in_ring(araddr) || arsize !== 3'd6 || arburst !== 2'd1 || arid !== 4'd0) begin
        fail($sformatf("read burst at %h, size %0d, burst %0d", araddr, arsize, arburst));
      end
      burst.address = araddr;
      burst.beats = arlen + 1;
      burst.due = cycle + READ_LATENCY;
      read_bursts.push_back(burst);
    end

    if (rvalid && rready === 1'b1) begin
      read_beat++;
      if (rlast) begin
        void'(read_bursts.pop_front());
        read_beat = 0;
        reads_done++;
      end
    end
  end

  // ===========================================================================
  // Transmit port
  // ===========================================================================

  Frame        received[$];
  byte_queue_t tx_bytes;
  bit          tx_open = 1'b0;

  always @(negedge clk) begin
    Frame frame;
    int unsigned kept;

    #0.1;
    if (tx_tvalid === 1'b1) begin
      kept = 0;
      while (kept < 64 && tx_tkeep[kept] === 1'b1) kept++;
      for (int lane = kept; lane < 64; lane++) begin
        if (tx_tkeep[lane] !== 1'b0) begin
          fail($sformatf("transmit tkeep %h not contiguous", tx_tkeep));
          break;
        end
      end
      if (tx_tlast !== 1'b1 && kept != 64) fail("transmit beat short before the last");
      for (int lane = 0; lane < kept; lane++) tx_bytes.push_back(tx_tdata[8*lane+:8]);
      tx_open = tx_tlast !== 1'b1;
      if (tx_tlast === 1'b1) begin
        frame = new;
        frame.data = tx_bytes;
        received.push_back(frame);
        tx_bytes.delete();
      end
    end else if (tx_open) begin
      fail("transmit valid dropped inside a frame");
    end
  end

  // ===========================================================================
  // Frame contents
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

  function automatic void place(ref byte_queue_t data, input int unsigned offset,
                                input int unsigned count, input logic [31:0] value);
    for (int unsigned index = 0; index < count; index++) begin
      data[offset+index] = value[8*(count-1-index)+:8];
    end
  endfunction

  // Ones' complement sum of 16-bit words over data[first +: count]
  function automatic logic [15:0] word_sum(input byte_queue_t data, input int unsigned first,
                                           input int unsigned count, input logic [15:0] start);
    logic [31:0] sum = start;
    for (int unsigned index = 0; index < count; index += 2) begin
      sum += {data[first+index], index + 1 < count ? data[first+index+1] : 8'h00};
      sum = sum[15:0] + sum[31:16];
    end
    return sum[15:0];
  endfunction

  function automatic logic [15:0] ip_header_sum(input byte_queue_t data, input int unsigned ip);
    return word_sum(data, ip, 20, 16'h0000);
  endfunction

  // Pseudo header, UDP header and payload
  function automatic logic [15:0] udp_sum(input byte_queue_t data, input int unsigned ip);
    logic [15:0] length = {data[ip+24], data[ip+25]};
    logic [31:0] sum;
    sum = word_sum(data, ip + 12, 8, 16'h0000) + 32'd17 + length;
    sum = sum[15:0] + sum[31:16];
    sum = sum[15:0] + sum[31:16];
    return word_sum(data, ip + 20, length, sum[15:0]);
  endfunction

  function automatic int unsigned payload_size(input int unsigned index);
    int unsigned sizes[8] = '{70, 151, 18, 301, 1000, 93, 1400, 41};
    return sizes[index % 8];
  endfunction

  function automatic int unsigned datagram_length(input int unsigned index);
    return 40 + payload_size(index);
  endfunction

  // RTP over UDP over IPv4 as sent, with an 802.1Q tag when asked
  function automatic byte_queue_t rx_frame(input int unsigned index, input bit with_tag,
                                           input logic [15:0] port);
    byte_queue_t data;
    int unsigned ip;
    int unsigned length = datagram_length(index);
    logic [15:0] seq = 16'(FIRST_SEQ + index);
    logic [15:0] checksum;

    put48(data, RX_DST_MAC);
    put48(data, RX_SRC_MAC);
    if (with_tag) begin
      put16(data, 16'h8100);
      put16(data, {4'd0, RX_VID});
    end
    put16(data, 16'h0800);
    ip = data.size();

    data.push_back(8'h45);
    data.push_back(ECN);
    put16(data, 16'(length));
    put16(data, seq ^ 16'h5A00);
    put16(data, 16'h0000);
    data.push_back(8'd32);
    data.push_back(8'd17);
    put16(data, 16'h0000);
    put32(data, RX_SRC_IP);
    put32(data, RX_DST_IP);

    put16(data, RX_SRC_PORT);
    put16(data, port);
    put16(data, 16'(length - 20));
    put16(data, 16'h0000);

    data.push_back(8'h80);
    data.push_back(8'd96);
    put16(data, seq);
    put32(data, 32'd1000 + FRAME_TICKS * index);
    put32(data, RX_SSRC);
    for (int unsigned byte_index = 0; byte_index < payload_size(index); byte_index++) begin
      data.push_back(8'((seq + byte_index) & 8'hFF));
    end

    checksum = ~ip_header_sum(data, ip);
    place(data, ip + 10, 2, checksum);
    checksum = ~udp_sum(data, ip);
    if (checksum == 0) checksum = 16'hFFFF;
    place(data, ip + 26, 2, checksum);
    return data;
  endfunction

  // Transmitted frame with the flow's headers. Its checksum bytes are left
  // zero here and checked by their sums.
  function automatic byte_queue_t tx_frame(input int unsigned index);
    byte_queue_t received_frame = rx_frame(index, 1'b0, RX_DST_PORT);
    byte_queue_t data;

    put48(data, DST_MAC);
    put48(data, SRC_MAC);
    put16(data, 16'h8100);
    put16(data, {VLAN_PCP, 1'b0, VLAN_VID});
    put16(data, 16'h0800);
    for (int unsigned offset = 14; offset < received_frame.size(); offset++) begin
      data.push_back(received_frame[offset]);
    end

    data[18+1] = {DSCP, ECN[1:0]};
    place(data, 18 + 10, 2, 32'h0000);
    place(data, 18 + 12, 4, SRC_IP);
    place(data, 18 + 16, 4, DST_IP);
    place(data, 18 + 20, 2, SRC_PORT);
    place(data, 18 + 22, 2, DST_PORT);
    place(data, 18 + 26, 2, 32'h0000);
    place(data, 18 + 36, 4, SSRC);
    return data;
  endfunction

  function automatic void check_frame(input int unsigned index, input Frame frame);
    byte_queue_t expected = tx_frame(index);
    int unsigned differences = 0;
    logic [15:0] seq;

    if (frame.data.size() < 18 + 40) begin
      fail($sformatf("frame %0d: %0d bytes", index, frame.data.size()));
      return;
    end
    seq = {frame.data[18+30], frame.data[18+31]};
    if (seq != FIRST_SEQ + index) begin
      fail($sformatf("frame %0d: sequence %0d, expected %0d", index, seq, FIRST_SEQ + index));
    end
    if (frame.data.size() != datagram_length(index) + 18) begin
      fail($sformatf("frame %0d: %0d bytes, expected %0d", index, frame.data.size(),
                     datagram_length(index) + 18));
      return;
    end
    for (int unsigned offset = 0; offset < expected.size(); offset++) begin
      if (offset == 18 + 10 || offset == 18 + 11 || offset == 18 + 26 || offset == 18 + 27) begin
        continue;
      end
      if (frame.data[offset] !== expected[offset]) begin
        differences++;
        if (differences <= 4) begin
          fail($sformatf("frame %0d byte %0d: %h, expected %h", index, offset, frame.data[offset],
                         expected[offset]));
        end
      end
    end
    if (ip_header_sum(frame.data, 18) !== 16'hFFFF) begin
      fail($sformatf("frame %0d: IPv4 header checksum %h%h wrong", index, frame.data[18+10],
                     frame.data[18+11]));
    end
    if ({frame.data[18+26], frame.data[18+27]} == 16'h0000 || udp_sum(frame.data, 18) !== 16'hFFFF)
    begin
      fail($sformatf("frame %0d: UDP checksum %h%h wrong", index, frame.data[18+26],
                     frame.data[18+27]));
    end
  endfunction

  // ===========================================================================
  // Receive legs
  // ===========================================================================

  Frame leg_frames[2][$];

  task automatic play_leg(input int leg);
    for (int item = 0; item < leg_frames[leg].size(); item++) begin
      Frame frame = leg_frames[leg][item];
      int unsigned beats = (frame.data.size() + 63) / 64;

      while (cycle < frame.start) @(negedge clk);
      for (int unsigned beat = 0; beat < beats; beat++) begin
        // Leg 1 leaves an idle cycle after the first beat of long frames
        if (leg == 1 && beat == 1) begin
          rx_tvalid[leg] = 1'b0;
          @(negedge clk);
        end
        rx_tdata[leg] = '0;
        rx_tkeep[leg] = '0;
        for (int unsigned lane = 0; lane < 64 && 64 * beat + lane < frame.data.size(); lane++) begin
          rx_tdata[leg][8*lane+:8] = frame.data[64*beat+lane];
          rx_tkeep[leg][lane] = 1'b1;
        end
        rx_tlast[leg]  = beat + 1 == beats;
        rx_tvalid[leg] = 1'b1;
        @(negedge clk);
      end
      rx_tvalid[leg] = 1'b0;
      rx_tlast[leg]  = 1'b0;
    end
  endtask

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

  task automatic flow_command(input logic [2:0] command);
    logic [31:0] status;
    set(REG_FLOW_SEL, FLOW);
    set(REG_FLOW_CMD, command);
    for (int attempt = 0; attempt < 200; attempt++) begin
      get(REG_FLOW_STATUS, status);
      if (!status[FLOW_ST_PENDING]) break;
    end
    if (status[FLOW_ST_PENDING] !== 1'b0 || status[FLOW_ST_REFUSED] !== 1'b0) begin
      fail($sformatf("flow command %0d: FLOW_STATUS %h", command, status));
    end
  endtask

  // Stages the key of one leg in way 0, or way 1 where the other leg took
  // the way 0 entry
  task automatic stage_key(input bit leg, inout logic [9:0] taken);
    logic [31:0] hashes;
    logic [ 1:0] way;
    logic [ 9:0] index;

    set(REG_LK_KEY_IP, RX_DST_IP);
    set(REG_LK_KEY_PORT, {15'd0, leg, RX_DST_PORT});
    get(REG_LK_HASH01, hashes);
    way   = leg == 1 && hashes[9:0] == taken ? 2'd1 : 2'd0;
    index = way == 0 ? hashes[9:0] : hashes[25:16];
    taken = index;
    set(REG_LK_ENTRY, {3'd0, 9'(FLOW), 3'd0, 1'b1, 2'd0, way, 2'd0, index});
    set(REG_LK_CMD, LK_OP_STAGE);
  endtask

  task automatic read_counter(input logic [1:0] group, input logic [3:0] index, input bit leg,
                              output longint unsigned value);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;

    set(REG_CNT_SEL, {2'd0, group, 3'd0, 9'(FLOW), 7'd0, leg, 4'd0, index});
    set(REG_CNT_CMD, CNT_OP_READ);
    for (int attempt = 0; attempt < 100; attempt++) begin
      get(REG_CNT_STATUS, status);
      if (!status[0]) break;
    end
    get(REG_CNT_DATA_LO, low);
    get(REG_CNT_DATA_HI, high);
    value = {high[15:0], low};
  endtask

  task automatic expect_counter(input string name, input logic [1:0] group,
                                input logic [3:0] index, input bit leg,
                                input longint unsigned expected);
    longint unsigned value;
    read_counter(group, index, leg, value);
    if (value != expected) begin
      fail($sformatf("%s leg %0d: %0d, expected %0d", name, leg, value, expected));
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  logic [47:0] expected_registers[MAX_REGISTERS];
  string       registers_file;

  int unsigned frames = FRAMES;

  initial begin
    void'($value$plusargs("frames=%d", frames));
    #((RUN_TIMEOUT + frames * FRAME_GAP) * 2.083);
    $error("run timed out at cycle %0d, %0d frames received", cycle, received.size());
    $finish;
  end

  initial begin
    logic        [31:0] data;
    logic        [ 1:0] response;
    bit                 timed_out;
    int unsigned        registers;
    int unsigned        register_errors;
    int unsigned        init_cycle;
    int unsigned        ready_cycle;
    int unsigned        tx_bytes_expected;
    int unsigned        sent_cycle;
    logic        [ 9:0] taken;
    Frame               frame;

    registers = 0;
    register_errors = 0;
    foreach (expected_registers[index]) expected_registers[index] = 'x;
    if (!$value$plusargs("registers=%s", registers_file)) begin
      $fatal(1, "no +registers=FILE given");
    end
    $readmemh(registers_file, expected_registers);
    if (frames <= LEG0_LOST) $fatal(1, "+frames=%0d leaves no frame after the one leg 0 loses", frames);

    // Reset from unknown state
    repeat (RESET_CYCLES) @(negedge clk);
    @(posedge clk);
    #0.2 rst_n = 1'b1;
    repeat (3) @(posedge clk);
    in_reset = 1'b0;
    repeat (CHECKED_CYCLES) @(negedge clk);
    if (unknown_cycles != 0) fail($sformatf("control outputs unknown in %0d cycles", unknown_cycles));

    // Reset values of the registers
    foreach (expected_registers[index]) begin
      if ($isunknown(expected_registers[index])) break;
      registers++;
      read_register(expected_registers[index][47:32], data, response, timed_out);
      if (timed_out || response !== 2'b00 || data !== expected_registers[index][31:0]) begin
        register_errors++;
        fail($sformatf("register %h: read %h response %b, expected %h",
                       expected_registers[index][47:32], data, response,
                       expected_registers[index][31:0]));
      end
    end
    if (registers == 0) fail("no register reset values read");
    $display("cycle %0d: %0d registers read, %0d wrong", cycle, registers, register_errors);

    // Initialization pass
    init_cycle = 0;
    while (init_cycle == 0 && cycle < INIT_TIMEOUT) begin
      get(REG_STATUS, data);
      if (data[STATUS_INIT_DONE] === 1'b1) init_cycle = cycle;
      else repeat (64) @(negedge clk);
    end
    if (init_cycle == 0) begin
      $error("INIT_DONE not set after %0d cycles", cycle);
      $finish;
    end
    $display("cycle %0d: initialization done", init_cycle);

    // Global registers
    set(REG_BUF_BASE_LO, BUF_BASE[31:0]);
    set(REG_BUF_BASE_HI, {16'd0, BUF_BASE[47:32]});
    set(REG_EGRESS_LATENCY, EGRESS_HOLD);
    set(REG_CTRL, 32'd1 << CTRL_RX_ENABLE);

    // Flow parameters, then ENABLE, then the keys of both legs
    set(REG_FLOW_PARAM0 + 4 * 0, {6'd0, 1'b1, 1'b0, 4'd0, 4'(RING_LOG2), 2'd0, 14'(RING_BASE)});
    set(REG_FLOW_PARAM0 + 4 * 1, TICK[31:0]);
    set(REG_FLOW_PARAM0 + 4 * 2, {8'd0, TICK[55:32]});
    set(REG_FLOW_PARAM0 + 4 * 3, DELAY);
    set(REG_FLOW_PARAM0 + 4 * 4, RATE_X[31:0]);
    set(REG_FLOW_PARAM0 + 4 * 5, {18'd0, RATE_X[45:32]});
    set(REG_FLOW_PARAM0 + 4 * 6, RATE_T[31:0]);
    set(REG_FLOW_PARAM0 + 4 * 7, {18'd0, RATE_T[45:32]});
    set(REG_FLOW_PARAM0 + 4 * 8, TAU);
    set(REG_FLOW_PARAM0 + 4 * 9, {VLAN_VID, 1'b0, VLAN_PCP, 4'd0, 12'(NOMINAL_LEN)});
    set(REG_FLOW_PARAM0 + 4 * 10, DST_MAC[31:0]);
    set(REG_FLOW_PARAM0 + 4 * 11, {SRC_MAC[15:0], DST_MAC[47:32]});
    set(REG_FLOW_PARAM0 + 4 * 12, SRC_MAC[47:16]);
    set(REG_FLOW_PARAM0 + 4 * 13, SRC_IP);
    set(REG_FLOW_PARAM0 + 4 * 14, DST_IP);
    set(REG_FLOW_PARAM0 + 4 * 15, {DST_PORT, SRC_PORT});
    set(REG_FLOW_PARAM0 + 4 * 16, SSRC);
    set(REG_FLOW_PARAM0 + 4 * 17, {26'd0, DSCP});
    flow_command(FLOW_OP_WRITE);
    flow_command(FLOW_OP_ENABLE);
    get(REG_FLOW_STATUS, data);
    if (data[FLOW_ST_ENABLED] !== 1'b1) fail($sformatf("flow not enabled, FLOW_STATUS %h", data));

    taken = 'x;
    stage_key(1'b0, taken);
    stage_key(1'b1, taken);
    get(REG_LK_STATUS, data);
    if (data[3:0] != 2) fail($sformatf("LK_STATUS %h after two STAGEs", data));
    set(REG_LK_CMD, LK_OP_COMMIT);
    for (int attempt = 0; attempt < 100; attempt++) begin
      get(REG_IRQ_STATUS, data);
      if (data[IRQ_COMMIT_DONE]) break;
    end
    if (data[IRQ_COMMIT_DONE] !== 1'b1) fail("COMMIT_DONE not set");
    set(REG_IRQ_STATUS, 32'd1 << IRQ_COMMIT_DONE);
    ready_cycle = cycle;
    $display("cycle %0d: flow %0d enabled and its keys committed", ready_cycle, FLOW);

    // Traffic: a warm-up frame on each leg ends the frame taken as in
    // progress at reset. Every frame goes on leg 0 and, a little later, on
    // leg 1 with a VLAN tag, except one that leg 0 loses.
    for (int leg = 0; leg < 2; leg++) begin
      frame = new;
      frame.data = rx_frame(0, 1'b0, RX_DST_PORT + 1);
      frame.start = ready_cycle + 4 + 8 * leg;
      leg_frames[leg].push_back(frame);
    end
    for (int unsigned index = 0; index < frames; index++) begin
      for (int leg = 0; leg < 2; leg++) begin
        if (leg == 0 && index == LEG0_LOST) continue;
        frame = new;
        frame.data = rx_frame(index, leg == 1, RX_DST_PORT);
        frame.start = ready_cycle + 100 + FRAME_GAP * index + LEG1_SKEW * leg;
        leg_frames[leg].push_back(frame);
      end
    end

    fork
      play_leg(0);
      play_leg(1);
    join
    $display("cycle %0d: %0d frames sent on leg 0, %0d on leg 1", cycle,
             leg_frames[0].size() - 1, leg_frames[1].size() - 1);

    sent_cycle = cycle;
    while (received.size() < frames && cycle < sent_cycle + DRAIN_TIMEOUT) @(negedge clk);
    repeat (2000) @(negedge clk);
    $display("cycle %0d: %0d frames transmitted, %0d writes and %0d reads of the packet memory",
             cycle, received.size(), writes_done, reads_done);

    // Transmitted frames, in sequence order
    if (received.size() != frames) begin
      fail($sformatf("%0d frames transmitted, expected %0d", received.size(), frames));
    end
    foreach (received[index]) begin
      if (index < frames) check_frame(index, received[index]);
    end
    if (writes_done != frames || reads_done != frames) begin
      fail($sformatf("%0d writes and %0d reads of the packet memory, expected %0d each",
                     writes_done, reads_done, frames));
    end

    // Counters
    tx_bytes_expected = 0;
    for (int unsigned index = 0; index < frames; index++) begin
      tx_bytes_expected += datagram_length(index) + 18;
    end
    expect_counter("RXC_NOT_READY", CNT_GROUP_LEG, RXC_NOT_READY, 1'b0, 1);
    expect_counter("RXC_NOT_READY", CNT_GROUP_LEG, RXC_NOT_READY, 1'b1, 1);
    expect_counter("RXC_FRAME", CNT_GROUP_LEG, RXC_FRAME, 1'b0, frames - 1);
    expect_counter("RXC_FRAME", CNT_GROUP_LEG, RXC_FRAME, 1'b1, frames);
    expect_counter("FLC_RECEIVED", CNT_GROUP_FLOW_LEG, FLC_RECEIVED, 1'b0, frames - 1);
    expect_counter("FLC_RECEIVED", CNT_GROUP_FLOW_LEG, FLC_RECEIVED, 1'b1, frames);
    expect_counter("FLC_ACCEPTED", CNT_GROUP_FLOW_LEG, FLC_ACCEPTED, 1'b0, frames - 1);
    expect_counter("FLC_ACCEPTED", CNT_GROUP_FLOW_LEG, FLC_ACCEPTED, 1'b1, 1);
    expect_counter("FLC_DUPLICATE", CNT_GROUP_FLOW_LEG, FLC_DUPLICATE, 1'b0, 0);
    expect_counter("FLC_DUPLICATE", CNT_GROUP_FLOW_LEG, FLC_DUPLICATE, 1'b1, frames - 1);
    expect_counter("FLC_LOST", CNT_GROUP_FLOW_LEG, FLC_LOST, 1'b0, 1);
    expect_counter("FC_TX_PACKETS", CNT_GROUP_FLOW, FC_TX_PACKETS, 1'b0, frames);
    expect_counter("FC_TX_BYTES", CNT_GROUP_FLOW, FC_TX_BYTES, 1'b0, tx_bytes_expected);
    expect_counter("FC_LATE_LAUNCH", CNT_GROUP_FLOW, FC_LATE_LAUNCH, 1'b0, 0);

    // No error, refusal or late launch was flagged
    get(REG_IRQ_STATUS, data);
    if ((data & ((1 << IRQ_WRITE_ERROR) | (1 << IRQ_READ_ERROR) | (1 << IRQ_RX_OVERFLOW) |
                 (1 << IRQ_CFG_REFUSED) | (1 << IRQ_LATE_LAUNCH))) != 0) begin
      fail($sformatf("IRQ_STATUS %h", data));
    end

    if (unknown_cycles != 0) fail($sformatf("control outputs unknown in %0d cycles", unknown_cycles));
    if (errors != 0) begin
      $error("%0d errors: control outputs unknown in %0d cycles, %0d of %0d registers wrong",
             errors, unknown_cycles, register_errors, registers);
    end else begin
      $display("passed: control outputs known from reset to cycle %0d, %0d registers read, initialization done at cycle %0d, %0d frames of flow %0d transmitted and counted",
               cycle, registers, init_cycle, received.size(), FLOW);
    end
    $finish;
  end

endmodule
