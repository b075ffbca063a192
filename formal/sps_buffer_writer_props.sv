// =============================================================================
// sps_buffer_writer_props.sv : formal harness of the buffer writer
// =============================================================================

module sps_buffer_writer_props
  import sps_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   dec_valid_i,
    input decision_t              dec_i,
    input logic      [DATA_W-1:0] buf0_rd_data_i,
    input logic      [DATA_W-1:0] buf1_rd_data_i,
    input logic                   m_axi_awready_i,
    input logic                   m_axi_wready_i,
    input logic      [       1:0] m_axi_bresp_i,
    input logic                   m_axi_bvalid_i,
    input logic                   written_ready_i,
    input logic                   track_i,
    input logic                   track_space_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned TALLY_W = 8;
  localparam int unsigned CREDIT_W = $clog2(DEC_QUEUE_DEPTH + 1);

  typedef logic [TALLY_W-1:0] tally_t;

  // ===========================================================================
  // Buffer writer under test
  // ===========================================================================

  global_cfg_t                  cfg;
  logic                         dec_credit;
  logic                         buf0_rd_en;
  logic        [ LEGBUF_AW-1:0] buf0_rd_addr;
  logic                         buf1_rd_en;
  logic        [ LEGBUF_AW-1:0] buf1_rd_addr;
  logic        [  NUM_LEGS-1:0] free_valid;
  logic        [   BEATS_W-1:0] free_beats    [NUM_LEGS];
  logic        [  AXI_ID_W-1:0] awid;
  logic        [AXI_ADDR_W-1:0] awaddr;
  logic        [           7:0] awlen;
  logic        [           2:0] awsize;
  logic        [           1:0] awburst;
  logic                         awlock;
  logic        [           3:0] awcache;
  logic        [           2:0] awprot;
  logic                         awvalid;
  logic        [    DATA_W-1:0] wdata;
  logic        [    KEEP_W-1:0] wstrb;
  logic                         wlast;
  logic                         wvalid;
  logic                         bready;
  logic                         written_valid;
  written_t                     written;
  logic                         write_error;

  sps_buffer_writer u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .dec_valid_i      (dec_valid_i),
      .dec_i            (dec_i),
      .dec_credit_o     (dec_credit),
      .buf0_rd_en_o     (buf0_rd_en),
      .buf0_rd_addr_o   (buf0_rd_addr),
      .buf0_rd_data_i   (buf0_rd_data_i),
      .buf0_free_valid_o(free_valid[0]),
      .buf0_free_beats_o(free_beats[0]),
      .buf1_rd_en_o     (buf1_rd_en),
      .buf1_rd_addr_o   (buf1_rd_addr),
      .buf1_rd_data_i   (buf1_rd_data_i),
      .buf1_free_valid_o(free_valid[1]),
      .buf1_free_beats_o(free_beats[1]),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awlock_o   (awlock),
      .m_axi_awcache_o  (awcache),
      .m_axi_awprot_o   (awprot),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      ('0),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (bready),
      .written_valid_o  (written_valid),
      .written_o        (written),
      .written_ready_i  (written_ready_i),
      .write_error_o    (write_error)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The buffer base is an unknown constant; only its slot-aligned bits count
  logic [AXI_ADDR_W-1:0] buf_base_q;

  always_ff @(posedge clk_i) begin
    buf_base_q <= buf_base_q;
  end

  always_comb begin
    cfg          = '0;
    cfg.buf_base = {buf_base_q[AXI_ADDR_W-1:SLOT_SHIFT], SLOT_SHIFT'(0)};
  end

  // Handshakes and tallies
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic written_fire;
  logic dec_write;

  assign aw_fire      = awvalid && m_axi_awready_i;
  assign w_fire       = wvalid && m_axi_wready_i;
  assign b_fire       = m_axi_bvalid_i && bready;
  assign written_fire = written_valid && written_ready_i;
  assign dec_write    = dec_valid_i && (dec_i.kind != DEC_DROP);

  logic   [CREDIT_W-1:0] credits_q;
  tally_t                decisions_q;
  tally_t                writes_q;
  tally_t                written_q;
  tally_t                credits_back_q;
  tally_t                aw_q;
  tally_t                w_bursts_q;
  tally_t                b_q;
  logic                  w_in_burst_q;
  logic                  b_hold_q;
  logic   [         1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q      <= CREDIT_W'(DEC_QUEUE_DEPTH);
      decisions_q    <= '0;
      writes_q       <= '0;
      written_q      <= '0;
      credits_back_q <= '0;
      aw_q           <= '0;
      w_bursts_q     <= '0;
      b_q            <= '0;
      w_in_burst_q   <= 1'b0;
      b_hold_q       <= 1'b0;
      b_resp_q       <= '0;
    end else begin
      credits_q      <= credits_q - CREDIT_W'(dec_valid_i) + CREDIT_W'(dec_credit);
      decisions_q    <= decisions_q + tally_t'(dec_valid_i);
      writes_q       <= writes_q + tally_t'(dec_write);
      written_q      <= written_q + tally_t'(written_fire);
      credits_back_q <= credits_back_q + tally_t'(dec_credit);
      aw_q           <= aw_q + tally_t'(aw_fire);
      w_bursts_q     <= w_bursts_q + tally_t'(w_fire && wlast);
      b_q            <= b_q + tally_t'(b_fire);
      if (w_fire) begin
        w_in_burst_q <= !wlast;
      end
      b_hold_q <= m_axi_bvalid_i && !bready;
      b_resp_q <= m_axi_bresp_i;
    end
  end

  // Decisions come with a credit and with lengths the parser lets through.
  // The memory answers a burst only after its last beat and holds a response
  // until it is taken.
  always_comb begin
    assume (rst_ni == !first_q);
    assume (!dec_valid_i || (credits_q != '0));
    assume (!dec_valid_i || (dec_i.kind inside {DEC_DROP, DEC_ACCEPT, DEC_COMMAND}));
    assume (!dec_valid_i || (dec_i.kind == DEC_COMMAND)
            || (dec_i.length >= LEN_W'(MIN_DGRAM_BYTES)) && (dec_i.length <= LEN_W'(MAX_DGRAM_BYTES)));
    assume (!m_axi_bvalid_i || (b_q != w_bursts_q));
    assume (!b_hold_q || m_axi_bvalid_i && (m_axi_bresp_i == b_resp_q));
  end

  // ===========================================================================
  // Tracked write or command
  // ===========================================================================

  function automatic logic [BEATS_W-1:0] beats_of(input logic [LEN_W-1:0] length);
    beats_of = BEATS_W'(({1'b0, length} + 13'd63) >> BEAT_SHIFT);
  endfunction

  // One accept or command, chosen freely, is followed to its WRITTEN, and an
  // accept also to its AW, its W burst and its B response. Each count of
  // events ahead starts from the events of earlier decisions still to come.
  logic                    start;
  logic                    tracking_q;
  logic                    done_q;
  decision_t               tracked_q;
  tally_t                  accepts_q;
  tally_t                  written_ahead_q;
  tally_t                  aw_ahead_q;
  tally_t                  w_ahead_q;
  tally_t                  b_ahead_q;
  logic                    aw_done_q;
  logic                    w_done_q;
  logic                    b_done_q;
  logic                    b_error_q;
  logic      [BEATS_W-1:0] beat_q;
  logic                    is_accept;
  logic                    tracked_written;
  logic                    tracked_aw;
  logic                    tracked_w;
  logic                    tracked_b;

  assign start           = dec_write && track_i && !tracking_q && !done_q;
  assign is_accept       = (tracked_q.kind == DEC_ACCEPT);

  assign tracked_written = tracking_q && written_fire && (written_ahead_q == '0);
  assign tracked_aw      = tracking_q && is_accept && !aw_done_q && aw_fire && (aw_ahead_q == '0);
  assign tracked_w       = tracking_q && is_accept && !w_done_q && w_fire && (w_ahead_q == '0);
  assign tracked_b       = tracking_q && is_accept && !b_done_q && b_fire && (b_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepts_q       <= '0;
      tracking_q      <= 1'b0;
      done_q          <= 1'b0;
      tracked_q       <= '0;
      written_ahead_q <= '0;
      aw_ahead_q      <= '0;
      w_ahead_q       <= '0;
      b_ahead_q       <= '0;
      aw_done_q       <= 1'b0;
      w_done_q        <= 1'b0;
      b_done_q        <= 1'b0;
      b_error_q       <= 1'b0;
      beat_q          <= '0;
    end else begin
      accepts_q <= accepts_q + tally_t'(dec_valid_i && (dec_i.kind == DEC_ACCEPT));

      if (start) begin
        tracking_q      <= 1'b1;
        tracked_q       <= dec_i;
        written_ahead_q <= writes_q - written_q - tally_t'(written_fire);
        aw_ahead_q      <= accepts_q - aw_q - tally_t'(aw_fire);
        w_ahead_q       <= accepts_q - w_bursts_q - tally_t'(w_fire && wlast);
        b_ahead_q       <= accepts_q - b_q - tally_t'(b_fire);
      end else if (tracking_q) begin
        if (tracked_written) begin
          tracking_q <= 1'b0;
          done_q     <= 1'b1;
        end else if (written_fire) begin
          written_ahead_q <= written_ahead_q - 1'b1;
        end

        if (tracked_aw) begin
          aw_done_q <= 1'b1;
        end else if (aw_fire && !aw_done_q) begin
          aw_ahead_q <= aw_ahead_q - 1'b1;
        end

        if (tracked_w) begin
          beat_q   <= beat_q + 1'b1;
          w_done_q <= wlast;
        end else if (w_fire && wlast && !w_done_q) begin
          w_ahead_q <= w_ahead_q - 1'b1;
        end

        if (tracked_b) begin
          b_done_q  <= 1'b1;
          b_error_q <= m_axi_bresp_i[1];
        end else if (b_fire && !b_done_q) begin
          b_ahead_q <= b_ahead_q - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Tracked leg buffer space
  // ===========================================================================

  // One accept or drop, chosen freely, is followed to the return of its beats
  // on its own leg
  logic                  space_start;
  logic                  space_tracking_q;
  logic                  space_done_q;
  logic                  space_leg_q;
  logic   [ BEATS_W-1:0] space_beats_q;
  tally_t                space_ahead_q;
  tally_t [NUM_LEGS-1:0] leg_decisions_q;
  tally_t [NUM_LEGS-1:0] leg_returns_q;
  logic                  tracked_return;

  assign space_start    = dec_valid_i && (dec_i.kind != DEC_COMMAND) && track_space_i
                       && !space_tracking_q && !space_done_q;
  assign tracked_return = space_tracking_q && free_valid[space_leg_q] && (space_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leg_decisions_q  <= '0;
      leg_returns_q    <= '0;
      space_tracking_q <= 1'b0;
      space_done_q     <= 1'b0;
      space_leg_q      <= 1'b0;
      space_beats_q    <= '0;
      space_ahead_q    <= '0;
    end else begin
      for (int unsigned leg = 0; leg < NUM_LEGS; leg++) begin
        leg_decisions_q[leg] <= leg_decisions_q[leg]
                              + tally_t'(dec_valid_i && (dec_i.kind != DEC_COMMAND)
                                         && (dec_i.leg == 1'(leg)));
        leg_returns_q[leg] <= leg_returns_q[leg] + tally_t'(free_valid[leg]);
      end
      if (space_start) begin
        space_tracking_q <= 1'b1;
        space_leg_q <= dec_i.leg;
        space_beats_q <= beats_of(dec_i.length);
        space_ahead_q    <= leg_decisions_q[dec_i.leg] - leg_returns_q[dec_i.leg]
                          - tally_t'(free_valid[dec_i.leg]);
      end else if (tracked_return) begin
        space_tracking_q <= 1'b0;
        space_done_q     <= 1'b1;
      end else if (space_tracking_q && free_valid[space_leg_q]) begin
        space_ahead_q <= space_ahead_q - 1'b1;
      end
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  written_t expect_written;

  always_comb begin
    expect_written.is_cmd    = (tracked_q.kind == DEC_COMMAND);
    expect_written.cmd       = tracked_q.cmd;
    expect_written.flow      = tracked_q.flow;
    expect_written.ext_seq   = tracked_q.ext_seq;
    expect_written.slot      = tracked_q.slot;
    expect_written.length    = tracked_q.length;
    expect_written.timestamp = tracked_q.timestamp;
    expect_written.arrival   = tracked_q.arrival;
    expect_written.start     = tracked_q.start;
    expect_written.resync    = tracked_q.resync;
    expect_written.error     = is_accept && b_error_q;
  end

  // WRITTEN leaves in decision order, one per accept or command, with the
  // fields of its decision and the outcome of its own B response
  a_bw_written_order : assert property (@(posedge clk_i)
    !rst_ni || !tracked_written
    || (written.is_cmd == expect_written.is_cmd) && (written.cmd == expect_written.cmd)
       && (written.flow == expect_written.flow) && (written.ext_seq == expect_written.ext_seq)
       && (written.slot == expect_written.slot) && (written.length == expect_written.length)
       && (written.timestamp == expect_written.timestamp)
       && (written.arrival == expect_written.arrival) && (written.start == expect_written.start)
       && (written.resync == expect_written.resync));
  a_bw_written_error : assert property (@(posedge clk_i)
    !rst_ni || !tracked_written || (written.error == expect_written.error));
  a_bw_written_after_b : assert property (@(posedge clk_i)
    !rst_ni || !tracked_written || !is_accept || b_done_q);
  a_bw_written_count : assert property (@(posedge clk_i)
    !rst_ni || !written_fire || (written_q != writes_q));

  // AW carries the accepts in decision order with their slot and length
  a_bw_aw_order : assert property (@(posedge clk_i)
    !rst_ni || !tracked_aw
    || (awaddr == cfg.buf_base + (AXI_ADDR_W'(tracked_q.slot) << SLOT_SHIFT))
       && (awlen == 8'(beats_of(tracked_q.length) - 1'b1)));
  a_bw_aw_count : assert property (@(posedge clk_i)
    !rst_ni || !aw_fire || (aw_q != writes_q));

  // No W burst starts before its AW, and each burst has the beats of its AW
  a_bw_w_after_aw : assert property (@(posedge clk_i)
    !rst_ni || !w_fire || w_in_burst_q || (w_bursts_q != aw_q));
  a_bw_w_last : assert property (@(posedge clk_i)
    !rst_ni || !tracked_w || (wlast == (beat_q == beats_of(tracked_q.length) - 1'b1)));

  // Leg buffer space comes back per leg in decision order, once per decision
  a_bw_space_order : assert property (@(posedge clk_i)
    !rst_ni || !tracked_return || (free_beats[space_leg_q] == space_beats_q));
  a_bw_space_count0 : assert property (@(posedge clk_i)
    !rst_ni || !free_valid[0] || (leg_returns_q[0] != leg_decisions_q[0]));
  a_bw_space_count1 : assert property (@(posedge clk_i)
    !rst_ni || !free_valid[1] || (leg_returns_q[1] != leg_decisions_q[1]));

  // A credit comes back once per decision, and the queue never overflows
  a_bw_credit : assert property (@(posedge clk_i)
    !rst_ni || !dec_credit || (credits_back_q != decisions_q));
  a_bw_queue_room : assert property (@(posedge clk_i)
    !rst_ni || !dec_valid_i || u_dut.dq_push_ready);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_bw_written_write : cover property (@(posedge clk_i)
    rst_ni && tracked_written && is_accept && (tracked_q.length > LEN_W'(64)));
  c_bw_written_cmd_behind : cover property (@(posedge clk_i)
    rst_ni && tracked_written && !is_accept && (written_q != '0));
  c_bw_space_after_accept : cover property (@(posedge clk_i)
    rst_ni && tracked_return && (leg_returns_q[space_leg_q] != '0));
  c_bw_error : cover property (@(posedge clk_i)
    rst_ni && tracked_written && expect_written.error);

  // verilog_format: on

endmodule
