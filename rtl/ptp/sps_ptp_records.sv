// =============================================================================
// sps_ptp_records.sv : per-source record queues and the record RAM
// =============================================================================

module sps_ptp_records
  import sps_ptp_pkg::*;
#(
  parameter  int unsigned SOURCES      = 10,
  parameter  int unsigned SOURCE_DEPTH = SOURCE_QUEUE_DEPTH,
  parameter  int unsigned QUEUE_DEPTH  = RECORD_QUEUE_DEPTH,
  localparam int unsigned COUNT_W      = $clog2(QUEUE_DEPTH + 1)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // Sources: rx ports, then tx ports, then external events
  input  logic [SOURCES-1:0]          in_valid_i,
  input  ptp_record_t [SOURCES-1:0]   in_record_i,

  // Queue head to the registers
  output logic                        head_valid_o,
  output ptp_record_t                 head_o,
  input  logic                        pop_i,
  output logic [COUNT_W-1:0]          count_o,

  output logic [SOURCES-1:0]          drop_o
);

  `include "sps_assert.svh"

  localparam int unsigned ADDR_W         = $clog2(QUEUE_DEPTH);
  localparam int unsigned SOURCE_COUNT_W = $clog2(SOURCE_DEPTH + 1);

  if (QUEUE_DEPTH != (1 << ADDR_W) || QUEUE_DEPTH < 2) begin : g_depth_check
    $error("QUEUE_DEPTH must be a power of two");
  end

  // ===========================================================================
  // Source queues
  // ===========================================================================

  logic [SOURCES-1:0]                     source_ready;
  logic [SOURCES-1:0]                     source_valid;
  logic [SOURCES-1:0]                     source_pop;
  logic [SOURCES-1:0][RECORD_W-1:0]       source_record;
  logic [SOURCES-1:0][SOURCE_COUNT_W-1:0] source_count;

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    sps_fifo #(
      .DEPTH (SOURCE_DEPTH),
      .WIDTH (RECORD_W)
    ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (in_valid_i[source]),
      .push_data_i  (in_record_i[source]),
      .push_ready_o (source_ready[source]),
      .pop_valid_o  (source_valid[source]),
      .pop_data_o   (source_record[source]),
      .pop_ready_i  (source_pop[source]),
      .count_o      (source_count[source])
    );
  end

  // A record that finds its queue full is lost here, and counted outside
  assign drop_o = in_valid_i & ~source_ready;

  // ===========================================================================
  // Round-robin move
  // ===========================================================================

  logic [COUNT_W-1:0] fill_q;
  logic [SOURCES-1:0] after_last_q;
  logic [SOURCES-1:0] request_after;
  logic [SOURCES-1:0] grant;
  logic               room;
  logic               move;
  logic [RECORD_W-1:0] moved;

  // The first requesting source after the last one served, else the first
  assign room          = (fill_q != COUNT_W'(QUEUE_DEPTH));
  assign request_after = source_valid & after_last_q;
  assign grant         = (request_after != '0) ? (request_after & (~request_after + 1'b1))
                                               : (source_valid & (~source_valid + 1'b1));
  assign move          = room && (source_valid != '0);
  assign source_pop    = room ? grant : '0;

  always_comb begin
    moved = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      moved = moved | (source_record[source] & {RECORD_W{grant[source]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q <= '0;
    end else if (move) begin
      after_last_q <= ~(grant | (grant - 1'b1));
    end
  end

  // ===========================================================================
  // Record RAM
  // ===========================================================================

  logic                stage_valid_q;
  logic [RECORD_W-1:0] stage_q;
  logic [ADDR_W-1:0]   wr_ptr_q;
  logic [ADDR_W-1:0]   rd_ptr_q;
  logic [COUNT_W-1:0]  stored_q;
  logic                head_valid_q;
  logic                pop;
  logic                read;
  logic [RECORD_W-1:0] head_data;

  // The RAM's read register is the head. It holds its data until the next
  // read, which is issued only when the head is empty or leaves.
  assign pop  = pop_i && head_valid_q;
  assign read = (stored_q != '0) && (!head_valid_q || pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      stored_q      <= '0;
      head_valid_q  <= 1'b0;
      fill_q        <= '0;
    end else begin
      stage_valid_q <= move;
      if (stage_valid_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q     <= stored_q + COUNT_W'(stage_valid_q) - COUNT_W'(read);
      head_valid_q <= read || (head_valid_q && !pop);
      fill_q       <= fill_q + COUNT_W'(move) - COUNT_W'(pop);
    end
  end

  // Record data needs no reset
  always_ff @(posedge clk_i) begin
    if (move) begin
      stage_q <= moved;
    end
  end

  sps_ram_1r1w #(
    .DEPTH (QUEUE_DEPTH),
    .WIDTH (RECORD_W)
  ) u_ram (
    .clk_i     (clk_i),
    .rd_en_i   (read),
    .rd_addr_i (rd_ptr_q),
    .rd_data_o (head_data),
    .wr_en_i   (stage_valid_q),
    .wr_addr_i (wr_ptr_q),
    .wr_data_i (stage_q)
  );

  assign head_valid_o = head_valid_q;
  assign head_o       = ptp_record_t'(head_data);
  assign count_o      = fill_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_source_count;

  assign unused_source_count = ^source_count;

  // verilog_format: off
  `SPS_ASSERT_HANDSHAKE(a_records_head, head_valid_o, pop_i, head_o)
  `SPS_ASSERT_KNOWN(a_records_known, {head_valid_o, count_o, drop_o})

  // Occupancy: the stage, the RAM and the head hold every moved record
  `SPS_ASSERT(a_records_fill_range, 32'(fill_q) <= QUEUE_DEPTH)
  `SPS_ASSERT(a_records_fill_parts, fill_q == stored_q + COUNT_W'(stage_valid_q)
                                             + COUNT_W'(head_valid_q))
  `SPS_ASSERT(a_records_no_move_full, !room |-> source_pop == '0)

  // One record moves per cycle, from a source that holds one
  `SPS_ASSERT(a_records_one_move, $onehot0(source_pop))
  `SPS_ASSERT(a_records_move_valid, (source_pop & ~source_valid) == '0)
  `SPS_ASSERT(a_records_move_waits, room && source_valid != '0 |-> move)

  // A record is dropped only at a full source queue
  `SPS_ASSERT(a_records_drop_full, (drop_o & ~in_valid_i) == '0)
  for (genvar source = 0; source < SOURCES; source++) begin : g_drop_check
    `SPS_ASSERT(a_records_drop_depth, drop_o[source]
                                      |-> 32'(source_count[source]) == SOURCE_DEPTH)
  end

  // Every source that waits is served within one round
  if (SOURCES > 1) begin : g_fairness
    for (genvar source = 0; source < SOURCES; source++) begin : g_source_wait
      logic [$clog2(SOURCES+1)-1:0] wait_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q <= '0;
        end else if (source_pop[source] || !source_valid[source]) begin
          wait_q <= '0;
        end else if (move) begin
          wait_q <= wait_q + 1'b1;
        end
      end

      `SPS_ASSERT(a_records_round_robin, 32'(wait_q) < SOURCES)
    end
  end

  `SPS_COVER(c_records_all_sources, in_valid_i == '1)
  `SPS_COVER(c_records_full, !room && source_valid != '0)
  `SPS_COVER(c_records_drop, drop_o != '0)
  `SPS_COVER(c_records_push_pop, pop && stage_valid_q)

  // verilog_format: on

endmodule
