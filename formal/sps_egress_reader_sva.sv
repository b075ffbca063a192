// =============================================================================
// sps_egress_reader_sva.sv : egress reader properties for simulation
// =============================================================================

module sps_egress_reader_sva
  import sps_pkg::*;
  import sps_egress_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input global_cfg_t                  cfg_i,
    input logic                         depart_valid_i,
    input depart_t                      depart_i,
    input logic                         depart_ready_o,
    input logic        [AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic        [           7:0] m_axi_arlen_o,
    input logic                         m_axi_arvalid_o,
    input logic                         m_axi_arready_i,
    input logic                         m_axi_rlast_i,
    input logic                         m_axi_rvalid_i,
    input logic                         m_axi_rready_o,
    input logic                         free_valid_o,
    input free_t                        free_o,
    input logic                         free_ready_i
);

  // ===========================================================================
  // Reference queues
  // ===========================================================================

  // Departures accepted and not yet read, and not yet freed. The queues are
  // deeper than the reads the reader may keep, so they never wrap onto an
  // entry still in use.
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned TALLY_W = 16;

  typedef logic [TALLY_W-1:0] tally_t;

  function automatic logic [BEATS_W-1:0] beats_of(input logic [LEN_W-1:0] length);
    beats_of = BEATS_W'(({1'b0, length} + 13'd63) >> BEAT_SHIFT);
  endfunction

  logic    accept;
  logic    ar_fire;
  logic    r_last_fire;
  logic    free_fire;
  depart_t model_q      [QUEUE_DEPTH];
  tally_t  departures_q;
  tally_t  ars_q;
  tally_t  bursts_q;
  tally_t  frees_q;
  depart_t ar_expect;
  depart_t free_expect;

  assign accept      = depart_valid_i && depart_ready_o;
  assign ar_fire     = m_axi_arvalid_o && m_axi_arready_i;
  assign r_last_fire = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;
  assign free_fire   = free_valid_o && free_ready_i;
  assign ar_expect   = model_q[PTR_W'(ars_q)];
  assign free_expect = model_q[PTR_W'(frees_q)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departures_q <= '0;
      ars_q        <= '0;
      bursts_q     <= '0;
      frees_q      <= '0;
    end else begin
      if (accept) begin
        model_q[PTR_W'(departures_q)] <= depart_i;
      end
      departures_q <= departures_q + tally_t'(accept);
      ars_q        <= ars_q + tally_t'(ar_fire);
      bursts_q     <= bursts_q + tally_t'(r_last_fire);
      frees_q      <= frees_q + tally_t'(free_fire);
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // Each departure gives one read burst, in order, of its slot and length
  a_er_ar_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire |-> ars_q != departures_q);
  a_er_ar_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire |-> (m_axi_araddr_o == {cfg_i.buf_base[AXI_ADDR_W-1:SLOT_SHIFT], SLOT_SHIFT'(0)}
                                   + (AXI_ADDR_W'(ar_expect.slot) << SLOT_SHIFT))
                && (m_axi_arlen_o == 8'(beats_of(ar_expect.length) - 1'b1)));

  // Each departure gives one FREE, in order, after its own burst
  a_er_free_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_fire |-> frees_q != departures_q);
  a_er_free_burst_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_fire |-> frees_q != bursts_q);
  a_er_free_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_fire |-> (free_o.flow == free_expect.flow) && (free_o.ext_seq == free_expect.ext_seq)
                  && (free_o.slot == free_expect.slot) && free_o.advance);

  // Reads outstanding stay within the specification's 64
  a_er_reads_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(tally_t'(ars_q - bursts_q)) <= MAX_READS);
  a_er_reads_issue_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire |-> 32'(tally_t'(ars_q - bursts_q)) < MAX_READS);
  a_er_model_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(tally_t'(departures_q - frees_q)) < QUEUE_DEPTH);

  // verilog_format: on

endmodule

bind sps_egress_reader sps_egress_reader_sva u_egress_reader_sva (.*);
