// =============================================================================
// sps_buffer_writer.sv : decision queue, packet writes and responses
// =============================================================================

module sps_buffer_writer
  import sps_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input global_cfg_t cfg_i,

    input  logic      dec_valid_i,
    input  decision_t dec_i,
    output logic      dec_credit_o,

    output logic                 buf0_rd_en_o,
    output logic [LEGBUF_AW-1:0] buf0_rd_addr_o,
    input  logic [   DATA_W-1:0] buf0_rd_data_i,
    output logic                 buf0_free_valid_o,
    output logic [  BEATS_W-1:0] buf0_free_beats_o,
    output logic                 buf1_rd_en_o,
    output logic [LEGBUF_AW-1:0] buf1_rd_addr_o,
    input  logic [   DATA_W-1:0] buf1_rd_data_i,
    output logic                 buf1_free_valid_o,
    output logic [  BEATS_W-1:0] buf1_free_beats_o,

    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awlock_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [    DATA_W-1:0] m_axi_wdata_o,
    output logic [    KEEP_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,

    output logic     written_valid_o,
    output written_t written_o,
    input  logic     written_ready_i,
    output logic     write_error_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned AW_DEPTH     = 4;
  localparam int unsigned SKID_DEPTH   = 4;
  localparam int unsigned OUT_DEPTH    = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned AHEAD_W      = $clog2(MAX_WRITES + 1);
  localparam int unsigned AW_COUNT_W   = $clog2(AW_DEPTH + 1);
  localparam int unsigned BYTES_W      = BEAT_SHIFT + 1;
  localparam int unsigned BASE_W       = AXI_ADDR_W - SLOT_SHIFT;

  localparam logic [2:0]  AXI_SIZE_64  = 3'd6;
  localparam logic [1:0]  AXI_INCR     = 2'b01;
  localparam logic [3:0]  AXI_CACHE    = 4'b0011;
  // verilog_format: on

  // WRITTEN fields held from the decision to its response
  typedef struct packed {
    logic                    is_cmd;
    flow_cmd_e               cmd;
    logic [FLOW_W-1:0] flow;
    logic [EXT_W-1:0]        ext_seq;
    logic [SLOT_W-1:0]       slot;
    logic [LEN_W-1:0]        length;
    logic [TS_W-1:0]         timestamp;
    logic [TIME_W-1:0]       arrival;
    logic                    start;
    logic                    resync;
  } track_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
  } aw_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic              last;
  } w_t;

  // ===========================================================================
  // Decision queue
  // ===========================================================================

  logic                                      dq_push_ready;
  logic                                      head_valid;
  decision_t                                 head;
  logic                                      dec_pop;
  logic      [                  BEATS_W-1:0] head_beats;
  logic                                      dec_credit_q;
  logic      [$clog2(DEC_QUEUE_DEPTH+1)-1:0] unused_dq_count;

  sps_ram_fifo #(
      .DEPTH(DEC_QUEUE_DEPTH),
      .WIDTH($bits(decision_t))
  ) u_dec_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(dec_valid_i),
      .push_data_i (dec_i),
      .push_ready_o(dq_push_ready),
      .pop_valid_o (head_valid),
      .pop_data_o  (head),
      .pop_ready_i (dec_pop),
      .count_o     (unused_dq_count)
  );

  assign head_beats = BEATS_W'(({1'b0, head.length} + 13'd63) >> BEAT_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_credit_q <= 1'b0;
    end else begin
      dec_credit_q <= dec_pop;
    end
  end

  assign dec_credit_o = dec_credit_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic                    cur_active_q;
  logic                    cur_leg_q;
  logic [   LEGBUF_AW-1:0] cur_ptr_q;
  logic [     BEATS_W-1:0] cur_beats_q;
  logic [     BEATS_W-1:0] cur_idx_q;
  logic [     BYTES_W-1:0] cur_last_bytes_q;
  logic [SKID_COUNT_W-1:0] skid_count;
  logic                    rd_pending_q;
  logic                    rd_leg_q;
  logic                    rd_last_q;
  logic [      KEEP_W-1:0] rd_strb_q;
  logic                    rd_issue;
  logic                    rd_last;
  logic [   LEGBUF_AW-1:0] rd_addr;
  logic                    cur_finish;
  logic                    can_take;
  logic                    aw_room;
  logic                    track_push_ready;
  logic                    pop_accept;
  logic                    pop_drop;
  logic                    pop_cmd;

  assign rd_issue   = cur_active_q
                   && ((skid_count + SKID_COUNT_W'(rd_pending_q)) < SKID_COUNT_W'(SKID_DEPTH));
  assign rd_last = (cur_idx_q == cur_beats_q - 1'b1);
  assign rd_addr = cur_ptr_q + LEGBUF_AW'(cur_idx_q);
  assign cur_finish = rd_issue && rd_last;
  assign can_take = !cur_active_q || cur_finish;

  // Space returns stay in order per leg, so a drop waits for the last read
  // of an accepted packet of the same leg.
  always_comb begin
    pop_accept = 1'b0;
    pop_drop   = 1'b0;
    pop_cmd    = 1'b0;
    if (head_valid && can_take) begin
      unique case (head.kind)
        DEC_ACCEPT:  pop_accept = aw_room && track_push_ready;
        DEC_COMMAND: pop_cmd = track_push_ready;
        default:     pop_drop = !(cur_finish && (head.leg == cur_leg_q));
      endcase
    end
  end

  assign dec_pop = pop_accept || pop_drop || pop_cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q     <= 1'b0;
      cur_leg_q        <= 1'b0;
      cur_ptr_q        <= '0;
      cur_beats_q      <= '0;
      cur_idx_q        <= '0;
      cur_last_bytes_q <= '0;
    end else begin
      if (pop_accept) begin
        cur_active_q     <= 1'b1;
        cur_leg_q        <= head.leg;
        cur_ptr_q        <= head.buf_ptr;
        cur_beats_q      <= head_beats;
        cur_idx_q        <= '0;
        cur_last_bytes_q <= {1'b0, head.length[BEAT_SHIFT-1:0] - 1'b1} + 1'b1;
      end else if (cur_finish) begin
        cur_active_q <= 1'b0;
      end else if (rd_issue) begin
        cur_idx_q <= cur_idx_q + 1'b1;
      end
    end
  end

  // Leg buffer reads, data one cycle later
  assign buf0_rd_en_o   = rd_issue && !cur_leg_q;
  assign buf1_rd_en_o   = rd_issue && cur_leg_q;
  assign buf0_rd_addr_o = rd_addr;
  assign buf1_rd_addr_o = rd_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= 1'b0;
      rd_leg_q     <= 1'b0;
      rd_last_q    <= 1'b0;
      rd_strb_q    <= '0;
    end else begin
      rd_pending_q <= rd_issue;
      if (rd_issue) begin
        rd_leg_q <= cur_leg_q;
        rd_last_q <= rd_last;
        rd_strb_q <= rd_last ? ({KEEP_W{1'b1}} >> (BYTES_W'(KEEP_W) - cur_last_bytes_q))
                             : {KEEP_W{1'b1}};
      end
    end
  end

  // ===========================================================================
  // Space returns
  // ===========================================================================

  logic [NUM_LEGS-1:0]              free_valid_q;
  logic [NUM_LEGS-1:0][BEATS_W-1:0] free_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= '0;
      free_beats_q <= '0;
    end else begin
      for (int leg = 0; leg < NUM_LEGS; leg++) begin
        free_valid_q[leg] <= (cur_finish && (cur_leg_q == 1'(leg)))
                          || (pop_drop && (head.leg == 1'(leg)));
        free_beats_q[leg] <= (cur_finish && (cur_leg_q == 1'(leg))) ? cur_beats_q : head_beats;
      end
    end
  end

  assign buf0_free_valid_o = free_valid_q[0];
  assign buf0_free_beats_o = free_beats_q[0];
  assign buf1_free_valid_o = free_valid_q[1];
  assign buf1_free_beats_o = free_beats_q[1];

  // ===========================================================================
  // Write address
  // ===========================================================================

  logic                  aw_stage_q;
  logic [    BASE_W-1:0] buf_base_q;
  logic [    SLOT_W-1:0] aw_slot_q;
  logic [           7:0] aw_len_q;
  aw_t                   aw_push_data;
  logic                  aw_push_ready;
  aw_t                   aw_head;
  logic                  aw_valid;
  logic                  aw_fire;
  logic [AW_COUNT_W-1:0] aw_count;

  // The slot address is formed one cycle after the pop, off the path from the
  // decision queue head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stage_q <= 1'b0;
      aw_slot_q  <= '0;
      aw_len_q   <= '0;
    end else begin
      aw_stage_q <= pop_accept;
      if (pop_accept) begin
        aw_slot_q <= head.slot;
        aw_len_q  <= 8'(head_beats - 1'b1);
      end
    end
  end

  assign aw_room = (aw_count + AW_COUNT_W'(aw_stage_q)) < AW_COUNT_W'(AW_DEPTH);

  // The buffer base is 2 KiB aligned, so only its upper bits are added. It is
  // registered here to keep the sum off the path from the register block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_base_q <= '0;
    end else begin
      buf_base_q <= cfg_i.buf_base[AXI_ADDR_W-1:SLOT_SHIFT];
    end
  end

  assign aw_push_data.addr = {buf_base_q + BASE_W'(aw_slot_q), {SLOT_SHIFT{1'b0}}};
  assign aw_push_data.len  = aw_len_q;

  sps_fifo #(
      .DEPTH(AW_DEPTH),
      .WIDTH($bits(aw_t))
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_stage_q),
      .push_data_i (aw_push_data),
      .push_ready_o(aw_push_ready),
      .pop_valid_o (aw_valid),
      .pop_data_o  (aw_head),
      .pop_ready_i (m_axi_awready_i),
      .count_o     (aw_count)
  );

  assign aw_fire         = aw_valid && m_axi_awready_i;
  assign m_axi_awvalid_o = aw_valid;
  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = aw_head.addr;
  assign m_axi_awlen_o   = aw_head.len;
  assign m_axi_awsize_o  = AXI_SIZE_64;
  assign m_axi_awburst_o = AXI_INCR;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = AXI_CACHE;
  assign m_axi_awprot_o  = '0;

  // ===========================================================================
  // Write data
  // ===========================================================================

  w_t                 skid_push_data;
  logic               skid_push_ready;
  logic               skid_valid;
  w_t                 skid_head;
  logic               w_allowed;
  logic               w_fire;
  logic               w_in_burst_q;
  logic [AHEAD_W-1:0] aw_ahead_q;

  assign skid_push_data.data = rd_leg_q ? buf1_rd_data_i : buf0_rd_data_i;
  assign skid_push_data.strb = rd_strb_q;
  assign skid_push_data.last = rd_last_q;

  sps_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH($bits(w_t))
  ) u_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rd_pending_q),
      .push_data_i (skid_push_data),
      .push_ready_o(skid_push_ready),
      .pop_valid_o (skid_valid),
      .pop_data_o  (skid_head),
      .pop_ready_i (m_axi_wready_i && w_allowed),
      .count_o     (skid_count)
  );

  // A burst starts on W only after its address has gone out on AW
  assign w_allowed      = w_in_burst_q || (aw_ahead_q != '0);
  assign w_fire         = m_axi_wvalid_o && m_axi_wready_i;
  assign m_axi_wvalid_o = skid_valid && w_allowed;
  assign m_axi_wdata_o  = skid_head.data;
  assign m_axi_wstrb_o  = skid_head.strb;
  assign m_axi_wlast_o  = skid_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_in_burst_q <= 1'b0;
      aw_ahead_q   <= '0;
    end else begin
      if (w_fire) begin
        w_in_burst_q <= !skid_head.last;
      end
      aw_ahead_q <= aw_ahead_q + AHEAD_W'(aw_fire) - AHEAD_W'(w_fire && !w_in_burst_q);
    end
  end

  // ===========================================================================
  // Tracking and responses
  // ===========================================================================

  track_t                             track_push_data;
  logic                               track_valid;
  track_t                             track_head;
  logic                               track_pop;
  logic     [            AHEAD_W-1:0] track_count;
  logic                               out_push_ready;
  logic                               cmd_out;
  logic                               b_fire;
  written_t                           written_d;
  logic                               write_error_q;
  logic     [$clog2(OUT_DEPTH+1)-1:0] unused_out_count;

  always_comb begin
    track_push_data.is_cmd    = pop_cmd;
    track_push_data.cmd       = head.cmd;
    track_push_data.flow      = head.flow;
    track_push_data.ext_seq   = head.ext_seq;
    track_push_data.slot      = head.slot;
    track_push_data.length    = head.length;
    track_push_data.timestamp = head.timestamp;
    track_push_data.arrival   = head.arrival;
    track_push_data.start     = head.start;
    track_push_data.resync    = head.resync;
  end

  sps_ram_fifo #(
      .DEPTH(MAX_WRITES),
      .WIDTH($bits(track_t))
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pop_accept || pop_cmd),
      .push_data_i (track_push_data),
      .push_ready_o(track_push_ready),
      .pop_valid_o (track_valid),
      .pop_data_o  (track_head),
      .pop_ready_i (track_pop),
      .count_o     (track_count)
  );

  // A command leaves as soon as every earlier write has its response
  assign cmd_out        = track_valid && track_head.is_cmd && out_push_ready;
  assign m_axi_bready_o = track_valid && !track_head.is_cmd && out_push_ready;
  assign b_fire         = m_axi_bvalid_i && m_axi_bready_o;
  assign track_pop      = cmd_out || b_fire;

  always_comb begin
    written_d.is_cmd    = track_head.is_cmd;
    written_d.cmd       = track_head.cmd;
    written_d.flow      = track_head.flow;
    written_d.ext_seq   = track_head.ext_seq;
    written_d.slot      = track_head.slot;
    written_d.length    = track_head.length;
    written_d.timestamp = track_head.timestamp;
    written_d.arrival   = track_head.arrival;
    written_d.start     = track_head.start;
    written_d.resync    = track_head.resync;
    // SLVERR and DECERR have bit 1 set, OKAY and EXOKAY succeed
    written_d.error     = !track_head.is_cmd && m_axi_bresp_i[1];
  end

  sps_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(written_t))
  ) u_written (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(track_pop),
      .push_data_i (written_d),
      .push_ready_o(out_push_ready),
      .pop_valid_o (written_valid_o),
      .pop_data_o  (written_o),
      .pop_ready_i (written_ready_i),
      .count_o     (unused_out_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_error_q <= 1'b0;
    end else begin
      write_error_q <= b_fire && m_axi_bresp_i[1];
    end
  end

  assign write_error_o = write_error_q;

  // Only the buffer base is used here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.rx_enable, cfg_i.buf_base[SLOT_SHIFT-1:0], cfg_i.port_rate,
                        cfg_i.port_overhead, cfg_i.egress_latency, cfg_i.resync_k,
                        cfg_i.stale_window, cfg_i.leg_holdoff, cfg_i.map_limit};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_dec_room, dec_valid_i |-> dq_push_ready)
  `SPS_ASSERT(a_dec_kind, dec_valid_i |-> (dec_i.kind inside {DEC_DROP, DEC_ACCEPT, DEC_COMMAND}))
  `SPS_ASSERT(
      a_dec_short,
      (dec_valid_i && (dec_i.kind != DEC_COMMAND)) |-> (dec_i.length >= LEN_W'(MIN_DGRAM_BYTES)))
  `SPS_ASSERT(
      a_dec_long,
      (dec_valid_i && (dec_i.kind != DEC_COMMAND)) |-> (dec_i.length <= LEN_W'(MAX_DGRAM_BYTES)))
  `SPS_ASSERT(a_skid_room, rd_pending_q |-> skid_push_ready)
  `SPS_ASSERT(a_aw_room, aw_stage_q |-> aw_push_ready)
  `SPS_ASSERT(a_free_legs, !(cur_finish && pop_drop && (head.leg == cur_leg_q)))
  `SPS_ASSERT(a_free_beats0, buf0_free_valid_o |-> (buf0_free_beats_o != '0))
  `SPS_ASSERT(a_free_beats1, buf1_free_valid_o |-> (buf1_free_beats_o != '0))
  `SPS_ASSERT(a_bid, m_axi_bvalid_i |-> (m_axi_bid_i == '0))
  `SPS_ASSERT(a_aw_ahead, aw_ahead_q <= AHEAD_W'(MAX_WRITES))
  `SPS_ASSERT_HANDSHAKE(a_aw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `SPS_ASSERT_HANDSHAKE(a_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                              m_axi_wlast_o})
  `SPS_ASSERT_HANDSHAKE(a_b, m_axi_bvalid_i, m_axi_bready_o, m_axi_bresp_i)
  `SPS_ASSERT_HANDSHAKE(a_written, written_valid_o, written_ready_i, written_o)
  `SPS_ASSERT_KNOWN(a_awvalid_known, m_axi_awvalid_o)
  `SPS_ASSERT_KNOWN(a_wvalid_known, m_axi_wvalid_o)
  `SPS_ASSERT_KNOWN(a_bready_known, m_axi_bready_o)
  `SPS_ASSERT_KNOWN(a_written_valid_known, written_valid_o)

  `SPS_COVER(c_back_to_back_accept, cur_finish && pop_accept)
  `SPS_COVER(c_drop_in_finish, cur_finish && pop_drop)
  `SPS_COVER(c_cmd_behind_writes, cmd_out)
  `SPS_COVER(c_b_held, m_axi_bvalid_i && !m_axi_bready_o)

`ifdef SPS_ASSERTIONS_ON
  // Outstanding writes and the beat count of every burst
  localparam int unsigned SVA_AW_W = $clog2(MAX_WRITES) + 1;

  logic [ AHEAD_W-1:0] sva_outstanding_q;
  logic [         7:0] sva_awlen_q       [2**SVA_AW_W];
  logic [SVA_AW_W-1:0] sva_aw_wr_q;
  logic [SVA_AW_W-1:0] sva_aw_rd_q;
  logic [         8:0] sva_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_outstanding_q <= '0;
      sva_aw_wr_q       <= '0;
      sva_aw_rd_q       <= '0;
      sva_beats_q       <= '0;
    end else begin
      sva_outstanding_q <= sva_outstanding_q + AHEAD_W'(aw_fire) - AHEAD_W'(b_fire);
      if (aw_fire) begin
        sva_aw_wr_q <= sva_aw_wr_q + 1'b1;
      end
      if (w_fire) begin
        sva_beats_q <= m_axi_wlast_o ? '0 : sva_beats_q + 1'b1;
        if (m_axi_wlast_o) begin
          sva_aw_rd_q <= sva_aw_rd_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      sva_awlen_q[sva_aw_wr_q] <= m_axi_awlen_o;
    end
  end

  `SPS_ASSERT(a_outstanding, sva_outstanding_q <= track_count)
  `SPS_ASSERT(a_b_after_aw, b_fire |-> (sva_outstanding_q != '0))
  `SPS_ASSERT(a_w_after_aw, w_fire |-> (sva_aw_wr_q != sva_aw_rd_q))
  `SPS_ASSERT(a_w_burst_length,
              w_fire |-> (m_axi_wlast_o == (sva_beats_q == {1'b0, sva_awlen_q[sva_aw_rd_q]})))
`endif

endmodule
