// =============================================================================
// sps_buffer_writer_sva.sv : buffer writer properties for simulation
// =============================================================================

module sps_buffer_writer_sva
  import sps_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input global_cfg_t                  cfg_i,
    input logic                         dec_valid_i,
    input decision_t                    dec_i,
    input logic                         dec_credit_o,
    input logic                         dq_push_ready,
    input logic                         buf0_free_valid_o,
    input logic        [   BEATS_W-1:0] buf0_free_beats_o,
    input logic                         buf1_free_valid_o,
    input logic        [   BEATS_W-1:0] buf1_free_beats_o,
    input logic        [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    input logic        [           7:0] m_axi_awlen_o,
    input logic                         m_axi_awvalid_o,
    input logic                         m_axi_awready_i,
    input logic                         m_axi_wlast_o,
    input logic                         m_axi_wvalid_o,
    input logic                         m_axi_wready_i,
    input logic        [           1:0] m_axi_bresp_i,
    input logic                         m_axi_bvalid_i,
    input logic                         m_axi_bready_o,
    input logic                         written_valid_o,
    input written_t                     written_o,
    input logic                         written_ready_i
);

  // ===========================================================================
  // Reference queues
  // ===========================================================================

  // Writes and commands in decision order, accepts alone in decision order,
  // and the beats of each accept or drop per leg. Pointers run free.
  localparam int unsigned SLOTS = 512;
  localparam int unsigned PTR_W = $clog2(SLOTS);

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic logic [BEATS_W-1:0] beats_of(input logic [LEN_W-1:0] length);
    beats_of = BEATS_W'(({1'b0, length} + 13'd63) >> BEAT_SHIFT);
  endfunction

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic written_fire;

  assign aw_fire      = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire       = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire       = m_axi_bvalid_i && m_axi_bready_o;
  assign written_fire = written_valid_o && written_ready_i;

  decision_t                             write_q       [   SLOTS];
  ptr_t                                  write_accept_q[   SLOTS];
  decision_t                             accept_q      [   SLOTS];
  logic                                  error_q       [   SLOTS];
  logic      [ BEATS_W-1:0]              space_q       [NUM_LEGS] [SLOTS];
  ptr_t                                  writes_in_q;
  ptr_t                                  writes_out_q;
  ptr_t                                  accepts_in_q;
  ptr_t                                  aw_q;
  ptr_t                                  w_bursts_q;
  ptr_t                                  b_q;
  ptr_t                                  space_in_q    [NUM_LEGS];
  ptr_t                                  space_out_q   [NUM_LEGS];
  ptr_t                                  decisions_q;
  ptr_t                                  credits_q;
  logic                                  w_in_burst_q;
  logic      [ BEATS_W-1:0]              beat_q;

  logic      [NUM_LEGS-1:0]              free_valid;
  logic      [NUM_LEGS-1:0][BEATS_W-1:0] free_beats;

  assign free_valid = {buf1_free_valid_o, buf0_free_valid_o};
  assign free_beats = {buf1_free_beats_o, buf0_free_beats_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_in_q  <= '0;
      writes_out_q <= '0;
      accepts_in_q <= '0;
      aw_q         <= '0;
      w_bursts_q   <= '0;
      b_q          <= '0;
      space_in_q   <= '{default: '0};
      space_out_q  <= '{default: '0};
      decisions_q  <= '0;
      credits_q    <= '0;
      w_in_burst_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      if (dec_valid_i) begin
        decisions_q <= decisions_q + 1'b1;
        if (dec_i.kind != DEC_DROP) begin
          write_q[writes_in_q]        <= dec_i;
          write_accept_q[writes_in_q] <= accepts_in_q;
          writes_in_q                 <= writes_in_q + 1'b1;
        end
        if (dec_i.kind == DEC_ACCEPT) begin
          accept_q[accepts_in_q] <= dec_i;
          accepts_in_q           <= accepts_in_q + 1'b1;
        end
        if (dec_i.kind != DEC_COMMAND) begin
          space_q[dec_i.leg][space_in_q[dec_i.leg]] <= beats_of(dec_i.length);
          space_in_q[dec_i.leg]                     <= space_in_q[dec_i.leg] + 1'b1;
        end
      end
      credits_q    <= credits_q + ptr_t'(dec_credit_o);
      writes_out_q <= writes_out_q + ptr_t'(written_fire);
      aw_q         <= aw_q + ptr_t'(aw_fire);
      if (w_fire) begin
        w_in_burst_q <= !m_axi_wlast_o;
        beat_q       <= m_axi_wlast_o ? '0 : beat_q + 1'b1;
        w_bursts_q   <= w_bursts_q + ptr_t'(m_axi_wlast_o);
      end
      if (b_fire) begin
        error_q[b_q] <= m_axi_bresp_i[1];
        b_q          <= b_q + 1'b1;
      end
      for (int unsigned leg = 0; leg < NUM_LEGS; leg++) begin
        space_out_q[leg] <= space_out_q[leg] + ptr_t'(free_valid[leg]);
      end
    end
  end

  decision_t head;
  ptr_t      head_accept;
  written_t  expect_written;
  decision_t aw_head;
  decision_t w_head;

  assign head        = write_q[writes_out_q];
  assign head_accept = write_accept_q[writes_out_q];
  assign aw_head     = accept_q[aw_q];
  assign w_head      = accept_q[w_bursts_q];

  always_comb begin
    expect_written.is_cmd    = (head.kind == DEC_COMMAND);
    expect_written.cmd       = head.cmd;
    expect_written.flow      = head.flow;
    expect_written.ext_seq   = head.ext_seq;
    expect_written.slot      = head.slot;
    expect_written.length    = head.length;
    expect_written.timestamp = head.timestamp;
    expect_written.arrival   = head.arrival;
    expect_written.start     = head.start;
    expect_written.resync    = head.resync;
    expect_written.error     = (head.kind == DEC_ACCEPT) && error_q[head_accept];
  end

  // Fields the properties do not look at
  logic unused_fields;
  assign unused_fields = ^{cfg_i, m_axi_bresp_i[0], head, aw_head, w_head};

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  a_bw_written_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    written_fire |-> {written_o.is_cmd, written_o.cmd, written_o.flow, written_o.ext_seq,
                      written_o.slot, written_o.length, written_o.timestamp, written_o.arrival,
                      written_o.start, written_o.resync}
                     == {expect_written.is_cmd, expect_written.cmd, expect_written.flow,
                         expect_written.ext_seq, expect_written.slot, expect_written.length,
                         expect_written.timestamp, expect_written.arrival, expect_written.start,
                         expect_written.resync});
  a_bw_written_error : assert property (@(posedge clk_i) disable iff (!rst_ni)
    written_fire |-> written_o.error == expect_written.error);
  a_bw_written_after_b : assert property (@(posedge clk_i) disable iff (!rst_ni)
    written_fire && (head.kind == DEC_ACCEPT) |-> head_accept != b_q);
  a_bw_written_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    written_fire |-> writes_out_q != writes_in_q);
  a_bw_aw_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire |-> m_axi_awaddr_o == {cfg_i.buf_base[AXI_ADDR_W-1:SLOT_SHIFT], SLOT_SHIFT'(0)}
                                  + (AXI_ADDR_W'(aw_head.slot) << SLOT_SHIFT)
                && m_axi_awlen_o == 8'(beats_of(aw_head.length) - 1'b1));
  a_bw_aw_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire |-> aw_q != accepts_in_q);
  a_bw_w_after_aw : assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire && !w_in_burst_q |-> w_bursts_q != aw_q);
  a_bw_w_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire |-> m_axi_wlast_o == (beat_q == beats_of(w_head.length) - 1'b1));
  a_bw_space_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!free_valid[0] || free_beats[0] == space_q[0][space_out_q[0]])
    && (!free_valid[1] || free_beats[1] == space_q[1][space_out_q[1]]));
  a_bw_space_count0 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid[0] |-> space_out_q[0] != space_in_q[0]);
  a_bw_space_count1 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid[1] |-> space_out_q[1] != space_in_q[1]);
  a_bw_credit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_credit_o |-> credits_q != decisions_q);
  a_bw_queue_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_valid_i |-> dq_push_ready);

  // verilog_format: on

endmodule

bind sps_buffer_writer sps_buffer_writer_sva u_buffer_writer_sva (.*);
