// =============================================================================
// sps_egress_buffer.sv : egress data buffer with packet commit
// =============================================================================

module sps_egress_buffer
  import sps_pkg::*;
  import sps_egress_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // Frame beats from the editor
  input  logic                 wr_valid_i,
  input  buf_beat_t            wr_beat_i,
  input  logic                 wr_flush_i,
  input  logic [L2_VLAN_W-1:0] wr_flush_data_i,
  input  logic                 end_valid_i,
  input  logic                 end_error_i,

  // Committed beats
  output logic                 head_valid_o,
  output buf_beat_t            head_beat_o,
  input  logic                 head_pop_i,

  // One beat left the memory
  output logic                 read_o
);

`include "sps_assert.svh"

  localparam int unsigned BEAT_W     = $bits(buf_beat_t);
  localparam int unsigned BANK_AW    = $clog2(BANK_DEPTH);
  localparam int unsigned PREFETCH   = 4;
  localparam int unsigned PF_COUNT_W = $clog2(PREFETCH + 1);

  // ===========================================================================
  // Write side
  // ===========================================================================

  // The flush beat of a frame goes to the address after its last beat in the
  // same cycle. Consecutive addresses sit in different banks, so each bank
  // takes at most one write per cycle.
  logic [BUF_PTR_W-1:0] wr_ptr_q;
  logic [BUF_PTR_W-1:0] wr_ptr_next;
  logic [BANK_AW-1:0]   flush_addr;
  logic [BUF_PTR_W-1:0] commit_ptr_q;
  buf_beat_t            flush_beat;
  logic [1:0]           bank_wr_en;
  logic [BANK_AW-1:0]   bank_wr_addr [2];
  buf_beat_t            bank_wr_data [2];

  always_comb begin
    flush_beat           = '0;
    flush_beat.data      = DATA_W'(wr_flush_data_i);
    flush_beat.last      = 1'b1;
    flush_beat.last_byte = 6'(wr_beat_i.info.frame_bytes - 1'b1);
    flush_beat.info      = wr_beat_i.info;
  end

  assign flush_addr    = wr_ptr_q[BANK_AW:1] + BANK_AW'(wr_ptr_q[0]);
  assign wr_ptr_next   = wr_ptr_q + BUF_PTR_W'(wr_valid_i) + BUF_PTR_W'(wr_flush_i);

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      if (wr_ptr_q[0] == 1'(bank)) begin
        bank_wr_en[bank]   = wr_valid_i;
        bank_wr_addr[bank] = wr_ptr_q[BANK_AW:1];
        bank_wr_data[bank] = wr_beat_i;
      end else begin
        bank_wr_en[bank]   = wr_flush_i;
        bank_wr_addr[bank] = flush_addr;
        bank_wr_data[bank] = flush_beat;
      end
    end
  end

  // A packet becomes readable only once its last beat is in, and a packet
  // that saw a read error is dropped by rewinding to the last commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      commit_ptr_q <= '0;
    end else if (end_valid_i && end_error_i) begin
      wr_ptr_q <= commit_ptr_q;
    end else begin
      wr_ptr_q <= wr_ptr_next;
      if (end_valid_i) begin
        commit_ptr_q <= wr_ptr_next;
      end
    end
  end

  // ===========================================================================
  // Memory
  // ===========================================================================

  logic [BUF_PTR_W-1:0]  rd_ptr_q;
  logic                  issue;
  logic                  inflight_q;
  logic                  inflight_bank_q;
  buf_beat_t             bank_rd_data [2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    sps_ram_1r1w #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (BEAT_W)
    ) u_ram (
      .clk_i     (clk_i),
      .rd_en_i   (issue && (rd_ptr_q[0] == 1'(bank))),
      .rd_addr_i (rd_ptr_q[BANK_AW:1]),
      .rd_data_o (bank_rd_data[bank]),
      .wr_en_i   (bank_wr_en[bank]),
      .wr_addr_i (bank_wr_addr[bank]),
      .wr_data_i (bank_wr_data[bank])
    );
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  // Reads are issued from registers alone and only with prefetch room for
  // every read in flight.
  logic                  pf_push_ready;
  logic [PF_COUNT_W-1:0] pf_count;

  assign issue = (commit_ptr_q != rd_ptr_q) &&
                 (pf_count + PF_COUNT_W'(inflight_q) < PF_COUNT_W'(PREFETCH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q        <= '0;
      inflight_q      <= 1'b0;
      inflight_bank_q <= 1'b0;
      read_o          <= 1'b0;
    end else begin
      if (issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      inflight_q      <= issue;
      inflight_bank_q <= rd_ptr_q[0];
      read_o          <= issue;
    end
  end

  sps_fifo #(
    .DEPTH (PREFETCH),
    .WIDTH (BEAT_W)
  ) u_prefetch (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (inflight_q),
    .push_data_i  (bank_rd_data[inflight_bank_q]),
    .push_ready_o (pf_push_ready),
    .pop_valid_o  (head_valid_o),
    .pop_data_o   (head_beat_o),
    .pop_ready_i  (head_pop_i),
    .count_o      (pf_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [BUF_PTR_W-1:0] used;
  logic [BUF_PTR_W-1:0] committed;

  assign used      = wr_ptr_q - rd_ptr_q;
  assign committed = commit_ptr_q - rd_ptr_q;

  logic unused_assert;

  assign unused_assert = ^{pf_push_ready, used, committed};

  `SPS_ASSERT(a_buf_used_bound, used <= BUF_PTR_W'(BUF_BEATS))
  `SPS_ASSERT(a_buf_committed_bound, committed <= used)
  `SPS_ASSERT(a_buf_prefetch_room, inflight_q |-> pf_push_ready)
  `SPS_ASSERT(a_buf_flush_pair, wr_flush_i |-> wr_valid_i && end_valid_i)
  `SPS_ASSERT(a_buf_write_room,
              wr_valid_i |-> BUF_PTR_W'(wr_ptr_next - rd_ptr_q) <= BUF_PTR_W'(BUF_BEATS))
  `SPS_ASSERT_KNOWN(a_buf_head_known, head_valid_o)

endmodule
