// =============================================================================
// sps_egress_queue.sv : RAM-backed FIFO with registered head
// =============================================================================

module sps_egress_queue #(
  parameter  int unsigned DEPTH   = 64,
  parameter  int unsigned WIDTH   = 32,
  localparam int unsigned ADDR_W  = $clog2(DEPTH),
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,

  input  logic             push_valid_i,
  input  logic [WIDTH-1:0] push_data_i,
  output logic             push_ready_o,

  output logic             pop_valid_o,
  output logic [WIDTH-1:0] pop_data_o,
  input  logic             pop_ready_i
);

`include "sps_assert.svh"

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [ADDR_W-1:0]  wr_ptr_q;
  logic [ADDR_W-1:0]  rd_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic               inflight_q;
  logic [WIDTH-1:0]   ram_rd_data;

  logic               push;
  logic               pop;
  logic               issue;

  assign push_ready_o = (stored_q != COUNT_W'(DEPTH));
  assign push         = push_valid_i && push_ready_o;

  sps_ram_1r1w #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_ram (
    .clk_i     (clk_i),
    .rd_en_i   (issue),
    .rd_addr_i (rd_ptr_q),
    .rd_data_o (ram_rd_data),
    .wr_en_i   (push),
    .wr_addr_i (wr_ptr_q),
    .wr_data_i (push_data_i)
  );

  // ===========================================================================
  // Head registers
  // ===========================================================================

  // Two head registers and one read in flight keep one pop per cycle going.
  // The pop comes from registers in every user, so it may steer the read.
  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] next_q;
  logic [1:0]       held_q;
  logic [1:0]       kept;

  assign pop_valid_o = (held_q != 2'd0);
  assign pop_data_o  = head_q;
  assign pop         = pop_valid_o && pop_ready_i;
  assign kept        = held_q - 2'(pop);
  assign issue       = (stored_q != '0) && (2'(kept) + 2'(inflight_q) < 2'd2);

  always_ff @(posedge clk_i) begin
    if (pop && held_q == 2'd2) begin
      head_q <= next_q;
    end
    if (inflight_q) begin
      if (kept == 2'd0) begin
        head_q <= ram_rd_data;
      end else begin
        next_q <= ram_rd_data;
      end
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      stored_q   <= '0;
      inflight_q <= 1'b0;
      held_q     <= 2'd0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (issue) begin
        rd_ptr_q <= (rd_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      stored_q   <= stored_q + COUNT_W'(push) - COUNT_W'(issue);
      inflight_q <= issue;
      held_q     <= kept + 2'(inflight_q);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_queue_stored_range, stored_q <= COUNT_W'(DEPTH))
  `SPS_ASSERT(a_queue_held_range, held_q <= 2'd2)
  `SPS_ASSERT(a_queue_no_overflow, push_valid_i |-> push_ready_o)
  `SPS_ASSERT_HANDSHAKE(a_queue_pop, pop_valid_o, pop_ready_i, pop_data_o)
  `SPS_ASSERT_KNOWN(a_queue_valid_known, pop_valid_o)

endmodule
