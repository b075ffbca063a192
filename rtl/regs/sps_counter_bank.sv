// =============================================================================
// sps_counter_bank.sv : RAM counter rows with read-modify-write
// =============================================================================

module sps_counter_bank
  import sps_pkg::*;
#(
  parameter  int unsigned ROWS     = 512,
  parameter  int unsigned COUNTERS = 4,
  parameter  int unsigned INC_W    = 16,
  localparam int unsigned ROW_W    = $clog2(ROWS),
  localparam int unsigned INDEX_W  = (COUNTERS > 1) ? $clog2(COUNTERS) : 1
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // One event per cycle, one increment per counter of the row
  input  logic                           event_valid_i,
  input  logic [ROW_W-1:0]               event_row_i,
  input  logic [COUNTERS-1:0][INC_W-1:0] event_inc_i,

  // Software read, optionally clearing the counter
  input  logic                           read_valid_i,
  output logic                           read_ready_o,
  input  logic [ROW_W-1:0]               read_row_i,
  input  logic [INDEX_W-1:0]             read_index_i,
  input  logic                           read_clear_i,
  output logic                           read_done_o,
  output logic [CNT_W-1:0]               read_data_o,

  output logic                           init_done_o
);

  `include "sps_assert.svh"

  localparam int unsigned SUM_W = INC_W + 1;
  localparam int unsigned ROW_BITS = COUNTERS * CNT_W;

  typedef logic [COUNTERS-1:0][SUM_W-1:0] amount_t;
  typedef logic [COUNTERS-1:0][CNT_W-1:0] row_data_t;

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic [ROW_W-1:0] init_row_q;
  logic             init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_row_q  <= init_row_q + 1'b1;
      init_done_q <= (init_row_q == ROW_W'(ROWS - 1));
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Event register
  // ===========================================================================

  logic             event_live;
  logic             event_valid_q;
  logic [ROW_W-1:0] event_row_q;
  amount_t          event_inc_q;

  assign event_live = event_valid_i && (event_inc_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_row_q   <= '0;
      event_inc_q   <= '0;
    end else begin
      event_valid_q <= event_live && init_done_q;
      if (event_live) begin
        event_row_q <= event_row_i;
        for (int unsigned i = 0; i < COUNTERS; i++) begin
          event_inc_q[i] <= SUM_W'(event_inc_i[i]);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 0: choose the operation and read the row
  // ===========================================================================

  // A software read takes the RAM read port from the event of its cycle.
  // That event waits in the deferred register and is merged with a later
  // event of the same row, or applied in the next cycle without one. Reads
  // are held off while an event waits, so no increment is ever dropped.
  logic                 defer_valid_q;
  logic [ROW_W-1:0]     defer_row_q;
  amount_t              defer_inc_q;
  logic                 read_take;
  logic                 event_on_read;
  logic                 event_on_defer;
  logic                 op_valid;
  logic [ROW_W-1:0]     op_row;
  amount_t              op_inc;
  logic                 op_read;
  logic                 defer_load;
  logic                 defer_drain;

  assign read_ready_o   = init_done_q && !defer_valid_q;
  assign read_take      = read_valid_i && read_ready_o;
  assign event_on_read  = event_valid_q && event_row_q == read_row_i;
  assign event_on_defer = event_valid_q && event_row_q == defer_row_q;

  always_comb begin
    op_valid    = 1'b0;
    op_row      = event_row_q;
    op_inc      = event_inc_q;
    op_read     = 1'b0;
    defer_load  = 1'b0;
    defer_drain = 1'b0;
    if (read_take) begin
      op_valid   = 1'b1;
      op_row     = read_row_i;
      op_read    = 1'b1;
      op_inc     = event_on_read ? event_inc_q : '0;
      defer_load = event_valid_q && !event_on_read;
    end else if (defer_valid_q) begin
      op_valid = 1'b1;
      op_row   = defer_row_q;
      for (int unsigned i = 0; i < COUNTERS; i++) begin
        op_inc[i] = defer_inc_q[i] + (event_on_defer ? event_inc_q[i] : '0);
      end
      defer_load  = event_valid_q && !event_on_defer;
      defer_drain = !defer_load;
    end else begin
      op_valid = event_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_valid_q <= 1'b0;
      defer_row_q   <= '0;
      defer_inc_q   <= '0;
    end else begin
      if (defer_load) begin
        defer_valid_q <= 1'b1;
        defer_row_q   <= event_row_q;
        defer_inc_q   <= event_inc_q;
      end else if (defer_drain) begin
        defer_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  logic                 s1_valid_q;
  logic [ROW_W-1:0]     s1_row_q;
  amount_t              s1_inc_q;
  logic                 s1_read_q;
  logic                 s1_clear_q;
  logic [INDEX_W-1:0]   s1_index_q;
  logic                 s1_from_s2_q;
  logic                 s1_from_s3_q;
  logic                 s2_valid_q;
  logic [ROW_W-1:0]     s2_row_q;
  row_data_t            s2_data_q;
  row_data_t            s3_data_q;
  logic                 done_q;
  logic [CNT_W-1:0]     done_data_q;
  row_data_t            ram_data;
  row_data_t            base;
  row_data_t            sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_row_q     <= '0;
      s1_inc_q     <= '0;
      s1_read_q    <= 1'b0;
      s1_clear_q   <= 1'b0;
      s1_index_q   <= '0;
      s1_from_s2_q <= 1'b0;
      s1_from_s3_q <= 1'b0;
      s2_valid_q   <= 1'b0;
      s2_row_q     <= '0;
      done_q       <= 1'b0;
    end else begin
      s1_valid_q   <= op_valid;
      s1_row_q     <= op_row;
      s1_inc_q     <= op_inc;
      s1_read_q    <= op_read;
      s1_clear_q   <= read_clear_i;
      s1_index_q   <= read_index_i;

      // Rows still on their way to the RAM are forwarded. Stage 2 writes
      // in the cycle the next row is read, and the RAM returns old data
      // then, so both stage 2 and stage 3 are candidates.
      s1_from_s2_q <= op_valid && s1_valid_q && s1_row_q == op_row;
      s1_from_s3_q <= op_valid && s2_valid_q && s2_row_q == op_row;

      s2_valid_q   <= s1_valid_q;
      s2_row_q     <= s1_row_q;
      done_q       <= s1_valid_q && s1_read_q;
    end
  end

  // Counter data needs no reset
  always_ff @(posedge clk_i) begin
    s2_data_q <= sum;
    s3_data_q <= s2_data_q;
    if (s1_valid_q && s1_read_q) begin
      done_data_q <= (32'(s1_index_q) < COUNTERS) ? base[s1_index_q] : '0;
    end
  end

  // ===========================================================================
  // Stage 1: add
  // ===========================================================================

  always_comb begin
    if (s1_from_s2_q) begin
      base = s2_data_q;
    end else if (s1_from_s3_q) begin
      base = s3_data_q;
    end else begin
      base = ram_data;
    end
    for (int unsigned i = 0; i < COUNTERS; i++) begin
      if (s1_read_q && s1_clear_q && s1_index_q == INDEX_W'(i)) begin
        sum[i] = CNT_W'(s1_inc_q[i]);
      end else begin
        sum[i] = base[i] + CNT_W'(s1_inc_q[i]);
      end
    end
  end

  assign read_done_o = done_q;
  assign read_data_o = done_data_q;

  // ===========================================================================
  // Counter memory
  // ===========================================================================

  logic              ram_wr_en;
  logic [ROW_W-1:0]  ram_wr_addr;
  logic [ROW_BITS-1:0] ram_wr_data;
  logic [ROW_BITS-1:0] ram_rd_data;

  // Stage 2 writes the row back
  assign ram_wr_en   = s2_valid_q || !init_done_q;
  assign ram_wr_addr = init_done_q ? s2_row_q : init_row_q;
  assign ram_wr_data = init_done_q ? ROW_BITS'(s2_data_q) : '0;
  assign ram_data    = row_data_t'(ram_rd_data);

  sps_ram_1r1w #(
    .DEPTH (ROWS),
    .WIDTH (ROW_BITS)
  ) u_ram (
    .clk_i     (clk_i),
    .rd_en_i   (op_valid),
    .rd_addr_i (op_row),
    .rd_data_o (ram_rd_data),
    .wr_en_i   (ram_wr_en),
    .wr_addr_i (ram_wr_addr),
    .wr_data_i (ram_wr_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  `SPS_ASSERT_HANDSHAKE(a_bank_read, read_valid_i, read_ready_o,
                        {read_row_i, read_index_i, read_clear_i})
  `SPS_ASSERT(a_bank_no_event_in_init, event_live |-> init_done_q)
  `SPS_ASSERT(a_bank_idle_in_init, !init_done_q |-> !op_valid && !s2_valid_q)

  // Forwarding picks the youngest row in flight
  `SPS_ASSERT(a_bank_fwd_s2, s1_valid_q && s2_valid_q && s1_row_q == s2_row_q |-> s1_from_s2_q)
  `SPS_ASSERT(a_bank_fwd_s3, s1_valid_q && $past(s2_valid_q) && s1_row_q == $past(s2_row_q)
                             |-> s1_from_s2_q || s1_from_s3_q)

  if ((2 ** INDEX_W) > COUNTERS) begin : g_index_check
    `SPS_ASSERT(a_bank_index, read_valid_i |-> 32'(read_index_i) < COUNTERS)
  end

`ifdef SPS_ASSERTIONS_ON
  // Reference totals and rows, simulation only. Every increment that enters
  // is applied or deferred, and every row written equals a plain model.
  logic [63:0] total_in_q;
  logic [63:0] total_applied_q;
  logic [63:0] deferred_total;
  row_data_t   model_q [ROWS];
  row_data_t   model_next;
  row_data_t   s1_model_q;
  row_data_t   s2_model_q;

  function automatic logic [63:0] amount_total(input amount_t amount);
    logic [63:0] total;
    total = '0;
    for (int unsigned i = 0; i < COUNTERS; i++) begin
      total += 64'(amount[i]);
    end
    return total;
  endfunction

  assign deferred_total = defer_valid_q ? amount_total(defer_inc_q) : '0;

  always_comb begin
    model_next = model_q[op_row];
    for (int unsigned i = 0; i < COUNTERS; i++) begin
      if (op_read && read_clear_i && read_index_i == INDEX_W'(i)) begin
        model_next[i] = CNT_W'(op_inc[i]);
      end else begin
        model_next[i] = model_next[i] + CNT_W'(op_inc[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_in_q      <= '0;
      total_applied_q <= '0;
    end else begin
      if (event_valid_q) begin
        total_in_q <= total_in_q + amount_total(event_inc_q);
      end
      if (op_valid) begin
        total_applied_q <= total_applied_q + amount_total(op_inc);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_done_q) begin
      model_q[init_row_q] <= '0;
    end else if (op_valid) begin
      model_q[op_row] <= model_next;
    end
    s1_model_q <= model_next;
    s2_model_q <= s1_model_q;
  end

  `SPS_ASSERT(a_bank_no_lost_event, total_in_q == total_applied_q + deferred_total)
  `SPS_ASSERT(a_bank_row_written, s2_valid_q |-> s2_data_q == s2_model_q)
`endif

  `SPS_COVER(c_bank_fwd_s2, s1_valid_q && s1_from_s2_q)
  `SPS_COVER(c_bank_fwd_s3, s1_valid_q && s1_from_s3_q && !s1_from_s2_q)
  `SPS_COVER(c_bank_defer, defer_load)
  `SPS_COVER(c_bank_defer_merge, defer_valid_q && event_on_defer)
  `SPS_COVER(c_bank_read_with_event, read_take && event_on_read)

  // verilog_format: on

endmodule
