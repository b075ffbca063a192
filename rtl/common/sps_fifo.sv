// =============================================================================
// sps_fifo.sv : synchronous valid/ready FIFO
// =============================================================================

module sps_fifo #(
  parameter int unsigned DEPTH = 16,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  input  logic               push_valid_i,
  input  logic [WIDTH-1:0]   push_data_i,
  output logic               push_ready_o,

  output logic               pop_valid_o,
  output logic [WIDTH-1:0]   pop_data_o,
  input  logic               pop_ready_i,

  output logic [COUNT_W-1:0] count_o
);

`include "sps_assert.svh"

  // Storage
  logic [WIDTH-1:0]   mem_q [DEPTH];
  logic [ADDR_W-1:0]  wr_ptr_q;
  logic [ADDR_W-1:0]  rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push;
  logic               pop;

  assign push_ready_o = (count_q != COUNT_W'(DEPTH));
  assign pop_valid_o  = (count_q != '0);
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign pop_data_o   = mem_q[rd_ptr_q];
  assign count_o      = count_q;

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Invariants
  `SPS_ASSERT(a_fifo_no_overflow, push_valid_i |-> push_ready_o || !push)
  // The range check is constant when DEPTH + 1 is a power of two
  if ((DEPTH + 1) != (1 << COUNT_W)) begin : g_count_range
    `SPS_ASSERT(a_fifo_count_range, count_q <= COUNT_W'(DEPTH))
  end
  `SPS_ASSERT_HANDSHAKE(a_fifo_pop, pop_valid_o, pop_ready_i, pop_data_o)

endmodule
