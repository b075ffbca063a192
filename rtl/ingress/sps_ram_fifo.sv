// =============================================================================
// sps_ram_fifo.sv : RAM-backed valid/ready FIFO
// =============================================================================

module sps_ram_fifo #(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             push_valid_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             push_ready_o,

    output logic             pop_valid_o,
    output logic [WIDTH-1:0] pop_data_o,
    input  logic             pop_ready_i,

    output logic [COUNT_W-1:0] count_o
);

  `include "sps_assert.svh"

  // The RAM answers one cycle after the address, so a small flop stage sits
  // in front of the output. A push into an empty FIFO bypasses the RAM.
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // The pointers wrap by overflow
  if (DEPTH != (1 << ADDR_W)) begin : g_depth_check
    $error("sps_ram_fifo DEPTH must be a power of two");
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic [    COUNT_W-1:0] count_q;
  logic [    COUNT_W-1:0] ram_count_q;
  logic [     ADDR_W-1:0] wr_ptr_q;
  logic [     ADDR_W-1:0] rd_ptr_q;
  logic                   reading_q;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   out_push;
  logic                   out_push_ready;
  logic [      WIDTH-1:0] out_push_data;
  logic                   out_pop_valid;
  logic [      WIDTH-1:0] ram_rd_data;
  logic                   push;
  logic                   pop;
  logic                   bypass;
  logic                   ram_write;
  logic                   ram_read;

  assign push_ready_o = (count_q != COUNT_W'(DEPTH));
  assign push = push_valid_i && push_ready_o;
  assign pop = out_pop_valid && pop_ready_i;
  assign bypass       = push && (ram_count_q == '0) && !reading_q
                      && (out_count != OUT_COUNT_W'(OUT_DEPTH));
  assign ram_write = push && !bypass;
  assign ram_read     = (ram_count_q != '0)
                      && ((out_count + OUT_COUNT_W'(reading_q)) != OUT_COUNT_W'(OUT_DEPTH));
  assign out_push = bypass || reading_q;
  assign out_push_data = reading_q ? ram_rd_data : push_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      ram_count_q <= '0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      reading_q   <= 1'b0;
    end else begin
      count_q     <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      ram_count_q <= ram_count_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      reading_q   <= ram_read;
      if (ram_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  sps_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_write),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_data_i)
  );

  sps_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(WIDTH)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_push),
      .push_data_i (out_push_data),
      .push_ready_o(out_push_ready),
      .pop_valid_o (out_pop_valid),
      .pop_data_o  (pop_data_o),
      .pop_ready_i (pop_ready_i),
      .count_o     (out_count)
  );

  assign pop_valid_o = out_pop_valid;
  assign count_o     = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_ram_fifo_count, count_q <= COUNT_W'(DEPTH))
  `SPS_ASSERT(a_ram_fifo_ram_count, ram_count_q <= count_q)
  `SPS_ASSERT(a_ram_fifo_out_room, out_push |-> out_push_ready)
  `SPS_ASSERT(a_ram_fifo_split, count_q == ram_count_q + COUNT_W'(reading_q) + COUNT_W'(out_count))
  `SPS_ASSERT_HANDSHAKE(a_ram_fifo_pop, pop_valid_o, pop_ready_i, pop_data_o)
  `SPS_ASSERT_KNOWN(a_ram_fifo_pop_valid_known, pop_valid_o)

endmodule
