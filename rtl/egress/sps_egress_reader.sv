// =============================================================================
// sps_egress_reader.sv : departure intake, DRAM reads and slot release
// =============================================================================

module sps_egress_reader
  import sps_pkg::*;
  import sps_egress_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  global_cfg_t           cfg_i,

  // Parameter writes
  input  logic                  param_valid_i,
  input  logic [FLOW_W-1:0]     param_flow_i,
  input  flow_params_t          param_i,

  // Departures
  input  logic                  depart_valid_i,
  input  depart_t               depart_i,
  output logic                  depart_ready_o,

  // Packet memory, read
  output logic [AXI_ID_W-1:0]   m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
  output logic [7:0]            m_axi_arlen_o,
  output logic [2:0]            m_axi_arsize_o,
  output logic [1:0]            m_axi_arburst_o,
  output logic                  m_axi_arlock_o,
  output logic [3:0]            m_axi_arcache_o,
  output logic [2:0]            m_axi_arprot_o,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]   m_axi_rid_i,
  input  logic [DATA_W-1:0]     m_axi_rdata_i,
  input  logic [1:0]            m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,

  // Read beats to the editor
  output logic                  beat_valid_o,
  output logic [DATA_W-1:0]     beat_data_o,
  output logic                  beat_first_o,
  output logic                  beat_last_o,
  output logic                  beat_error_o,
  output edit_ctx_t             beat_ctx_o,

  // Buffer space returned
  input  logic                  buf_read_i,
  input  logic [RELEASE_W-1:0]  end_release_i,

  // Slot release
  output logic                  free_valid_o,
  output free_t                 free_o,
  input  logic                  free_ready_i,

  output logic                  read_error_o
);

`include "sps_assert.svh"

  localparam int unsigned AR_ADDR_W  = AXI_ADDR_W - SLOT_SHIFT;
  localparam int unsigned AR_LEN_W   = BEATS_W - 1;
  localparam int unsigned AR_CNT_W   = $clog2(MAX_READS + 1);
  localparam int unsigned EP_W       = $bits(egress_params_t);
  localparam int unsigned FREE_W     = $bits(free_t);
  localparam int unsigned FREE_CNT_W = $clog2(FREE_FIFO_DEPTH + 1);

  typedef struct packed {
    logic [AR_ADDR_W-1:0] addr;
    logic [AR_LEN_W-1:0]  len;
  } ar_req_t;

  // Departure with its launch time half added
  typedef struct packed {
    logic [FLOW_W-1:0]  flow;
    logic [EXT_W-1:0]   ext_seq;
    logic [SLOT_W-1:0]  slot;
    logic [LEN_W-1:0]   length;
    logic [TIME_W-1:16] adt_high;
    logic [16:0]        launch_low;
    logic               hold;
    logic [BEATS_W-1:0] beats;
    logic               flush;
    logic               flush_vlan;
  } stage_t;

  localparam int unsigned AR_W = $bits(ar_req_t);

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Parameter memory
  // ===========================================================================

  logic           accept;
  logic           param_write;
  egress_params_t param_write_data;
  egress_params_t param_read_data;
  logic           forward_q;
  egress_params_t forward_data_q;

  assign param_write               = param_valid_i && run_q;
  assign param_write_data.dst_mac  = param_i.dst_mac;
  assign param_write_data.src_mac  = param_i.src_mac;
  assign param_write_data.vlan_en  = param_i.vlan_en;
  assign param_write_data.vlan_pcp = param_i.vlan_pcp;
  assign param_write_data.vlan_vid = param_i.vlan_vid;
  assign param_write_data.src_ip   = param_i.src_ip;
  assign param_write_data.dst_ip   = param_i.dst_ip;
  assign param_write_data.dscp     = param_i.dscp;
  assign param_write_data.src_port = param_i.src_port;
  assign param_write_data.dst_port = param_i.dst_port;
  assign param_write_data.ssrc     = param_i.ssrc;

  sps_ram_1r1w #(
    .DEPTH (NUM_FLOWS),
    .WIDTH (EP_W)
  ) u_param_ram (
    .clk_i     (clk_i),
    .rd_en_i   (accept),
    .rd_addr_i (depart_i.flow),
    .rd_data_o (param_read_data),
    .wr_en_i   (param_write),
    .wr_addr_i (param_flow_i),
    .wr_data_i (param_write_data)
  );

  // A write to the flow being read returns the new fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= accept && param_write && (param_flow_i == depart_i.flow);
    end
  end

  always_ff @(posedge clk_i) begin
    if (param_write) begin
      forward_data_q <= param_write_data;
    end
  end

  // ===========================================================================
  // Departure intake
  // ===========================================================================

  logic       depart_ready_q;
  logic       stage_valid_q;
  stage_t     stage_q;
  logic [5:0] tail_bytes;

  assign depart_ready_o = depart_ready_q;
  assign accept         = depart_valid_i && depart_ready_q;

  // Bytes of the last datagram beat decide whether the L2 header adds a beat
  assign tail_bytes = depart_i.length[5:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage_q.flow       <= depart_i.flow;
      stage_q.ext_seq    <= depart_i.ext_seq;
      stage_q.slot       <= depart_i.slot;
      stage_q.length     <= depart_i.length;
      stage_q.adt_high   <= depart_i.adt[TIME_W-1:16];
      stage_q.launch_low <= 17'(depart_i.adt[15:0]) + 17'(cfg_i.egress_latency);
      stage_q.hold       <= (cfg_i.egress_latency != '0);
      stage_q.beats      <= BEATS_W'(depart_i.length[LEN_W-1:BEAT_SHIFT]) +
                            BEATS_W'(tail_bytes != 6'd0);
      stage_q.flush      <= (tail_bytes == 6'd0) || (tail_bytes > 6'(BEAT_BYTES - L2_BYTES));
      stage_q.flush_vlan <= (tail_bytes == 6'd0) ||
                            (tail_bytes > 6'(BEAT_BYTES - L2_VLAN_BYTES));
    end
  end

  // ===========================================================================
  // Read request
  // ===========================================================================

  ar_req_t        ar_push;
  logic           entry_valid_q;
  stage_t         entry_q;
  egress_params_t entry_params_q;
  track_t         track_push;

  // The parameters are registered before use, so the memory output has a
  // cycle of its own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      entry_q        <= stage_q;
      entry_params_q <= forward_q ? forward_data_q : param_read_data;
    end
  end

  always_comb begin
    track_push                      = '0;
    track_push.ctx.params           = entry_params_q;
    track_push.ctx.info.flow        = entry_q.flow;
    track_push.ctx.info.launch_time = {entry_q.adt_high + (TIME_W - 16)'(entry_q.launch_low[16]),
                                       entry_q.launch_low[15:0]};
    track_push.ctx.info.hold        = entry_q.hold;
    track_push.ctx.info.frame_bytes = (LEN_W + 1)'(entry_q.length) +
                                      (entry_params_q.vlan_en ? (LEN_W + 1)'(L2_VLAN_BYTES)
                                                              : (LEN_W + 1)'(L2_BYTES));
    track_push.ctx.dram_beats       = entry_q.beats;
    track_push.ctx.flush            = entry_params_q.vlan_en ? entry_q.flush_vlan : entry_q.flush;
    track_push.ext_seq              = entry_q.ext_seq;
    track_push.slot                 = entry_q.slot;
  end

  assign ar_push.addr = cfg_i.buf_base[AXI_ADDR_W-1:SLOT_SHIFT] + AR_ADDR_W'(stage_q.slot);
  assign ar_push.len  = AR_LEN_W'(stage_q.beats - 1'b1);

  // ===========================================================================
  // Read tracking
  // ===========================================================================

  logic   track_push_ready;
  logic   track_valid;
  track_t track_head;
  logic   track_pop;

  sps_egress_queue #(
    .DEPTH (MAX_READS),
    .WIDTH ($bits(track_t))
  ) u_track_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (entry_valid_q),
    .push_data_i  (track_push),
    .push_ready_o (track_push_ready),
    .pop_valid_o  (track_valid),
    .pop_data_o   (track_head),
    .pop_ready_i  (track_pop)
  );

  // ===========================================================================
  // Address channel
  // ===========================================================================

  logic                ar_fifo_ready;
  logic                ar_fifo_valid;
  ar_req_t             ar_fifo_data;
  logic                ar_load;
  logic                ar_valid_q;
  ar_req_t             ar_q;
  logic [AR_CNT_W-1:0] ar_fifo_count;

  sps_fifo #(
    .DEPTH (MAX_READS),
    .WIDTH (AR_W)
  ) u_ar_fifo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (stage_valid_q),
    .push_data_i  (ar_push),
    .push_ready_o (ar_fifo_ready),
    .pop_valid_o  (ar_fifo_valid),
    .pop_data_o   (ar_fifo_data),
    .pop_ready_i  (ar_load),
    .count_o      (ar_fifo_count)
  );

  assign ar_load = !ar_valid_q || m_axi_arready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= ar_fifo_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load && ar_fifo_valid) begin
      ar_q <= ar_fifo_data;
    end
  end

  assign m_axi_arid_o    = '0;
  assign m_axi_araddr_o  = {ar_q.addr, SLOT_SHIFT'(0)};
  assign m_axi_arlen_o   = 8'(ar_q.len);
  assign m_axi_arsize_o  = 3'(BEAT_SHIFT);
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_arvalid_o = ar_valid_q;

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic                  free_push_ready;
  logic [FREE_CNT_W-1:0] free_count;
  logic                  free_pending;
  logic                  r_accept;
  logic                  r_valid_q;
  logic [DATA_W-1:0]     r_data_q;
  logic                  r_last_q;
  logic                  r_error_q;
  logic                  first_q;
  logic                  error_q;
  logic                  packet_error;
  free_t                 free_push;

  // The FREE of a last beat held in the input register counts as queued
  assign free_pending   = r_valid_q && r_last_q;
  assign m_axi_rready_o = run_q &&
                          (free_count + FREE_CNT_W'(free_pending) < FREE_CNT_W'(FREE_FIFO_DEPTH));
  assign r_accept       = m_axi_rvalid_i && m_axi_rready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_accept) begin
      r_data_q  <= m_axi_rdata_i;
      r_last_q  <= m_axi_rlast_i;
      // SLVERR and DECERR have bit 1 set, OKAY and EXOKAY succeed
      r_error_q <= m_axi_rresp_i[1];
    end
  end

  assign packet_error = error_q || r_error_q;
  assign track_pop    = r_valid_q && r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q      <= 1'b1;
      error_q      <= 1'b0;
      read_error_o <= 1'b0;
    end else begin
      if (r_valid_q) begin
        first_q <= r_last_q;
        error_q <= packet_error && !r_last_q;
      end
      read_error_o <= track_pop && packet_error;
    end
  end

  assign beat_valid_o = r_valid_q;
  assign beat_data_o  = r_data_q;
  assign beat_first_o = first_q;
  assign beat_last_o  = r_last_q;
  assign beat_error_o = packet_error;
  assign beat_ctx_o   = track_head.ctx;

  // ===========================================================================
  // Slot release
  // ===========================================================================

  always_comb begin
    free_push         = '0;
    free_push.flow    = track_head.ctx.info.flow;
    free_push.ext_seq = track_head.ext_seq;
    free_push.slot    = track_head.slot;
    free_push.advance = 1'b1;
  end

  sps_fifo #(
    .DEPTH (FREE_FIFO_DEPTH),
    .WIDTH (FREE_W)
  ) u_free_fifo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (track_pop),
    .push_data_i  (free_push),
    .push_ready_o (free_push_ready),
    .pop_valid_o  (free_valid_o),
    .pop_data_o   (free_o),
    .pop_ready_i  (free_ready_i),
    .count_o      (free_count)
  );

  // ===========================================================================
  // Reservation and read slots
  // ===========================================================================

  logic [BUF_COUNT_W-1:0]   reserved_q;
  logic [BUF_COUNT_W-1:0]   reserved_d;
  logic [TRACK_COUNT_W-1:0] tracked_q;
  logic [TRACK_COUNT_W-1:0] tracked_d;

  always_comb begin
    reserved_d = reserved_q - BUF_COUNT_W'(buf_read_i) - BUF_COUNT_W'(end_release_i);
    if (stage_valid_q) begin
      reserved_d = reserved_d + BUF_COUNT_W'(stage_q.beats) + 1'b1;
    end
    tracked_d = tracked_q + TRACK_COUNT_W'(accept) - TRACK_COUNT_W'(track_pop);
  end

  // Ready is raised only from the counts after this cycle, and no count but
  // an accepted departure takes room, so ready stays up until it is used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q     <= '0;
      tracked_q      <= '0;
      depart_ready_q <= 1'b0;
    end else begin
      reserved_q     <= reserved_d;
      tracked_q      <= tracked_d;
      depart_ready_q <= run_q && !accept &&
                        (reserved_d <= BUF_COUNT_W'(RESERVE_LIMIT)) &&
                        (tracked_d < TRACK_COUNT_W'(MAX_READS));
    end
  end

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;

  assign unused_inputs = ^{cfg_i.rx_enable,
                           cfg_i.buf_base[SLOT_SHIFT-1:0],
                           cfg_i.port_rate,
                           cfg_i.port_overhead,
                           cfg_i.resync_k,
                           cfg_i.stale_window,
                           cfg_i.leg_holdoff,
                           cfg_i.map_limit,
                           param_i.ring_base,
                           param_i.ring_log,
                           param_i.tick,
                           param_i.delay,
                           param_i.class_two,
                           param_i.rate_x,
                           param_i.rate_t,
                           param_i.tau,
                           param_i.nominal_len,
                           m_axi_rid_i,
                           track_push_ready,
                           ar_fifo_ready,
                           ar_fifo_count,
                           free_push_ready};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef SPS_ASSERTIONS_ON
  // Reads issued and not yet finished, departures and FREE events sent
  logic [TRACK_COUNT_W-1:0] reads_q;
  logic [BEATS_W-1:0]       beat_count_q;
  logic [31:0]              departures_q;
  logic [31:0]              frees_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q      <= '0;
      beat_count_q <= '0;
      departures_q <= '0;
      frees_q      <= '0;
    end else begin
      departures_q <= departures_q + 32'(accept);
      frees_q      <= frees_q + 32'(free_valid_o && free_ready_i);
      reads_q <= reads_q + TRACK_COUNT_W'(m_axi_arvalid_o && m_axi_arready_i)
                         - TRACK_COUNT_W'(r_accept && m_axi_rlast_i);
      if (r_valid_q) begin
        beat_count_q <= r_last_q ? '0 : beat_count_q + 1'b1;
      end
    end
  end
`endif

  `SPS_ASSERT(a_depart_ready_held, (depart_ready_o && !depart_valid_i) |=> depart_ready_o)
  `SPS_ASSERT_HANDSHAKE(a_depart, depart_valid_i, depart_ready_o, depart_i)
  `SPS_ASSERT_HANDSHAKE(a_ar, m_axi_arvalid_o, m_axi_arready_i,
                        {m_axi_araddr_o, m_axi_arlen_o})
  `SPS_ASSERT_HANDSHAKE(a_r, m_axi_rvalid_i, m_axi_rready_o,
                        {m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i})
  `SPS_ASSERT_HANDSHAKE(a_free, free_valid_o, free_ready_i, free_o)
  `SPS_ASSERT(a_reads_bound, reads_q <= TRACK_COUNT_W'(MAX_READS))
  `SPS_ASSERT(a_reads_tracked, reads_q <= tracked_q)
  `SPS_ASSERT(a_tracked_bound, tracked_q <= TRACK_COUNT_W'(MAX_READS))
  `SPS_ASSERT(a_reserved_bound, reserved_q <= BUF_COUNT_W'(BUF_BEATS))
  `SPS_ASSERT(a_track_push_room, entry_valid_q |-> track_push_ready)
  `SPS_ASSERT(a_ar_push_room, stage_valid_q |-> ar_fifo_ready)
  `SPS_ASSERT(a_r_in_burst, m_axi_rvalid_i |-> reads_q != '0)
  `SPS_ASSERT(a_r_id, m_axi_rvalid_i |-> m_axi_rid_i == '0)
  `SPS_ASSERT(a_beat_tracked, r_valid_q |-> track_valid)
  `SPS_ASSERT(a_free_room, track_pop |-> free_push_ready)
  `SPS_ASSERT(a_free_per_departure,
              departures_q - frees_q == 32'(tracked_q) + 32'(free_count))
  `SPS_ASSERT(a_burst_length,
              r_valid_q |-> r_last_q == (beat_count_q == track_head.ctx.dram_beats - 1'b1))
  `SPS_ASSERT(a_rready_full,
              (run_q && !m_axi_rready_o) |->
              free_count + FREE_CNT_W'(free_pending) == FREE_CNT_W'(FREE_FIFO_DEPTH))
  `SPS_ASSERT_KNOWN(a_arvalid_known, m_axi_arvalid_o)
  `SPS_ASSERT_KNOWN(a_rready_known, m_axi_rready_o)
  `SPS_ASSERT_KNOWN(a_depart_ready_known, depart_ready_o)
  `SPS_COVER(c_reads_full, reads_q == TRACK_COUNT_W'(MAX_READS))
  `SPS_COVER(c_rready_low, run_q && !m_axi_rready_o)
  `SPS_COVER(c_read_error, read_error_o)

endmodule
