// =============================================================================
// sps_egress_reader_props.sv : formal harness of the egress reader
// =============================================================================

module sps_egress_reader_props
  import sps_pkg::*;
  import sps_egress_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    depart_valid_i,
    input depart_t                 depart_i,
    input logic                    m_axi_arready_i,
    input logic                    m_axi_rlast_i,
    input logic    [          1:0] m_axi_rresp_i,
    input logic                    m_axi_rvalid_i,
    input logic                    buf_read_i,
    input logic    [RELEASE_W-1:0] end_release_i,
    input logic                    free_ready_i,
    input logic                    track_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned TALLY_W = 8;

  typedef logic [TALLY_W-1:0] tally_t;

  // ===========================================================================
  // Reader under test
  // ===========================================================================

  global_cfg_t                   cfg;
  flow_params_t                  param;
  logic                          depart_ready;
  logic         [  AXI_ID_W-1:0] arid;
  logic         [AXI_ADDR_W-1:0] araddr;
  logic         [           7:0] arlen;
  logic         [           2:0] arsize;
  logic         [           1:0] arburst;
  logic                          arlock;
  logic         [           3:0] arcache;
  logic         [           2:0] arprot;
  logic                          arvalid;
  logic                          rready;
  logic                          beat_valid;
  logic         [    DATA_W-1:0] beat_data;
  logic                          beat_first;
  logic                          beat_last;
  logic                          beat_error;
  edit_ctx_t                     beat_ctx;
  logic                          free_valid;
  free_t                         free;
  logic                          read_error;

  // The buffer base and the launch latency are unknown constants
  logic         [AXI_ADDR_W-1:0] buf_base_q;
  logic         [          15:0] latency_q;

  always_ff @(posedge clk_i) begin
    buf_base_q <= buf_base_q;
    latency_q  <= latency_q;
  end

  always_comb begin
    cfg                = '0;
    cfg.buf_base       = {buf_base_q[AXI_ADDR_W-1:SLOT_SHIFT], SLOT_SHIFT'(0)};
    cfg.egress_latency = latency_q;
    param              = '0;
  end

  sps_egress_reader u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .param_valid_i  (1'b0),
      .param_flow_i   ('0),
      .param_i        (param),
      .depart_valid_i (depart_valid_i),
      .depart_i       (depart_i),
      .depart_ready_o (depart_ready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready),
      .beat_valid_o   (beat_valid),
      .beat_data_o    (beat_data),
      .beat_first_o   (beat_first),
      .beat_last_o    (beat_last),
      .beat_error_o   (beat_error),
      .beat_ctx_o     (beat_ctx),
      .buf_read_i     (buf_read_i),
      .end_release_i  (end_release_i),
      .free_valid_o   (free_valid),
      .free_o         (free),
      .free_ready_i   (free_ready_i),
      .read_error_o   (read_error)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  function automatic logic [BEATS_W-1:0] beats_of(input logic [LEN_W-1:0] length);
    beats_of = BEATS_W'(({1'b0, length} + 13'd63) >> BEAT_SHIFT);
  endfunction

  logic accept;
  logic ar_fire;
  logic r_last_fire;
  logic free_fire;

  assign accept      = depart_valid_i && depart_ready;
  assign ar_fire     = arvalid && m_axi_arready_i;
  assign r_last_fire = m_axi_rvalid_i && rready && m_axi_rlast_i;
  assign free_fire   = free_valid && free_ready_i;

  tally_t                 departures_q;
  tally_t                 ars_q;
  tally_t                 bursts_q;
  tally_t                 frees_q;
  logic   [BUF_COUNT_W:0] returned;

  assign returned = (BUF_COUNT_W + 1)'(buf_read_i) + (BUF_COUNT_W + 1)'(end_release_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departures_q <= '0;
      ars_q        <= '0;
      bursts_q     <= '0;
      frees_q      <= '0;
    end else begin
      departures_q <= departures_q + tally_t'(accept);
      ars_q        <= ars_q + tally_t'(ar_fire);
      bursts_q     <= bursts_q + tally_t'(r_last_fire);
      frees_q      <= frees_q + tally_t'(free_fire);
    end
  end

  // Departures carry lengths the ingress lets through. Read data comes only
  // for issued bursts, and the buffer returns no more beats than it holds.
  always_comb begin
    assume (rst_ni == !first_q);
    assume (!depart_valid_i || (depart_i.length >= LEN_W'(MIN_DGRAM_BYTES))
            && (depart_i.length <= LEN_W'(MAX_DGRAM_BYTES)));
    assume (!m_axi_rvalid_i || (bursts_q != ars_q));
    assume (returned <= (BUF_COUNT_W + 1)'(u_dut.reserved_q));
  end

  // ===========================================================================
  // Tracked departure
  // ===========================================================================

  // One accepted departure, chosen freely, is followed to its read burst and
  // its FREE. The events of earlier departures still to come are counted
  // down, so the tracked one must be the next when none is left ahead.
  logic    start;
  logic    tracking_q;
  logic    done_q;
  depart_t tracked_q;
  tally_t  ar_ahead_q;
  tally_t  free_ahead_q;
  logic    ar_done_q;
  logic    tracked_ar;
  logic    tracked_free;

  assign start        = accept && track_i && !tracking_q && !done_q;
  assign tracked_ar   = tracking_q && !ar_done_q && ar_fire && (ar_ahead_q == '0);
  assign tracked_free = tracking_q && free_fire && (free_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q   <= 1'b0;
      done_q       <= 1'b0;
      tracked_q    <= '0;
      ar_ahead_q   <= '0;
      free_ahead_q <= '0;
      ar_done_q    <= 1'b0;
    end else begin
      if (start) begin
        tracking_q   <= 1'b1;
        tracked_q    <= depart_i;
        ar_ahead_q   <= departures_q - ars_q - tally_t'(ar_fire);
        free_ahead_q <= departures_q - frees_q - tally_t'(free_fire);
      end else if (tracking_q) begin
        if (tracked_free) begin
          tracking_q <= 1'b0;
          done_q     <= 1'b1;
        end else if (free_fire) begin
          free_ahead_q <= free_ahead_q - 1'b1;
        end

        if (tracked_ar) begin
          ar_done_q <= 1'b1;
        end else if (ar_fire && !ar_done_q) begin
          ar_ahead_q <= ar_ahead_q - 1'b1;
        end
      end
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // Each departure gives one read burst, in order, of its slot and length
  a_er_ar_order : assert property (@(posedge clk_i)
    !rst_ni || !tracked_ar
    || (araddr == cfg.buf_base + (AXI_ADDR_W'(tracked_q.slot) << SLOT_SHIFT))
       && (arlen == 8'(beats_of(tracked_q.length) - 1'b1)));
  a_er_ar_count : assert property (@(posedge clk_i)
    !rst_ni || !ar_fire || (ars_q != departures_q));

  // Each departure gives one FREE, in order, after its own burst
  a_er_free_order : assert property (@(posedge clk_i)
    !rst_ni || !tracked_free
    || (free.flow == tracked_q.flow) && (free.ext_seq == tracked_q.ext_seq)
       && (free.slot == tracked_q.slot) && free.advance);
  a_er_free_after_burst : assert property (@(posedge clk_i)
    !rst_ni || !tracked_free || ar_done_q);
  a_er_free_count : assert property (@(posedge clk_i)
    !rst_ni || !free_fire || (frees_q != departures_q));
  a_er_free_burst_count : assert property (@(posedge clk_i)
    !rst_ni || !free_fire || (frees_q != bursts_q));

  // Reads outstanding stay within the specification's 64
  a_er_reads_bound : assert property (@(posedge clk_i)
    !rst_ni || (32'(tally_t'(ars_q - bursts_q)) <= MAX_READS));
  a_er_reads_issue_bound : assert property (@(posedge clk_i)
    !rst_ni || !ar_fire || (32'(tally_t'(ars_q - bursts_q)) < MAX_READS));

  // Inductive strengthening: each departure is counted in exactly one place
  // of the read path
  tally_t pending_pop;
  tally_t before_ar;
  tally_t in_queue;

  assign pending_pop = tally_t'(u_dut.r_valid_q && u_dut.r_last_q);
  assign before_ar   = tally_t'(u_dut.stage_valid_q) + tally_t'(u_dut.ar_fifo_count)
                     + tally_t'(u_dut.ar_valid_q);
  assign in_queue    = tally_t'(u_dut.stage_valid_q) + tally_t'(u_dut.entry_valid_q)
                     + tally_t'(u_dut.u_track_queue.stored_q)
                     + tally_t'(u_dut.u_track_queue.inflight_q)
                     + tally_t'(u_dut.u_track_queue.held_q);

  a_er_step_ar : assert property (@(posedge clk_i)
    !rst_ni || (tally_t'(departures_q - ars_q) == before_ar));
  a_er_step_track : assert property (@(posedge clk_i)
    !rst_ni || (tally_t'(departures_q - bursts_q + pending_pop) == tally_t'(u_dut.tracked_q)));
  a_er_step_queue : assert property (@(posedge clk_i)
    !rst_ni || (in_queue == tally_t'(u_dut.tracked_q)));
  a_er_step_free : assert property (@(posedge clk_i)
    !rst_ni || (tally_t'(departures_q - frees_q)
                == tally_t'(u_dut.tracked_q) + tally_t'(u_dut.free_count)));
  a_er_step_bound : assert property (@(posedge clk_i)
    !rst_ni || (32'(u_dut.tracked_q) <= MAX_READS));
  a_er_step_free_fifo : assert property (@(posedge clk_i)
    !rst_ni || (32'(u_dut.free_count) <= FREE_FIFO_DEPTH));
  a_er_step_ar_fifo : assert property (@(posedge clk_i)
    !rst_ni || (32'(u_dut.ar_fifo_count) <= MAX_READS));
  a_er_step_stored : assert property (@(posedge clk_i)
    !rst_ni || (32'(u_dut.u_track_queue.stored_q) <= MAX_READS));
  a_er_step_held : assert property (@(posedge clk_i)
    !rst_ni || (u_dut.u_track_queue.held_q + 2'(u_dut.u_track_queue.inflight_q) <= 2'd2));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_er_free_behind : cover property (@(posedge clk_i)
    rst_ni && tracked_free && (frees_q != '0));
  c_er_two_bursts_open : cover property (@(posedge clk_i)
    rst_ni && tracked_ar && (ars_q != bursts_q));

  // verilog_format: on

endmodule
