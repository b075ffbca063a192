// =============================================================================
// sps_fifo_sva.sv : FIFO properties for simulation
// =============================================================================

module sps_fifo_sva #(
    parameter  int unsigned DEPTH       = 16,
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned SHOW_CYCLES = 0,
    localparam int unsigned COUNT_W     = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_valid_i,
    input logic [  WIDTH-1:0] push_data_i,
    input logic               push_ready_o,
    input logic               pop_valid_o,
    input logic [  WIDTH-1:0] pop_data_o,
    input logic               pop_ready_i,
    input logic [COUNT_W-1:0] count_o
);

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               push;
  logic               pop;
  logic [  WIDTH-1:0] model_q  [DEPTH];
  logic [  PTR_W-1:0] head_q;
  logic [  PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] fill_q;
  logic [        1:0] hidden_q;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      fill_q   <= '0;
      hidden_q <= '0;
    end else begin
      if (push) begin
        model_q[tail_q] <= push_data_i;
        tail_q          <= (32'(tail_q) == DEPTH - 1) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (32'(head_q) == DEPTH - 1) ? '0 : head_q + 1'b1;
      end
      fill_q <= fill_q + COUNT_W'(push) - COUNT_W'(pop);
      if ((fill_q != '0) && !pop_valid_o) begin
        hidden_q <= (hidden_q == '1) ? hidden_q : hidden_q + 1'b1;
      end else begin
        hidden_q <= '0;
      end
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  a_fifo_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> pop_data_o == model_q[head_q]);
  a_fifo_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_o == fill_q);
  a_fifo_push_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_ready_o == (32'(fill_q) < DEPTH));
  a_fifo_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_o |-> fill_q != '0);
  a_fifo_shown : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(hidden_q) <= SHOW_CYCLES);

  // verilog_format: on

endmodule

bind sps_fifo sps_fifo_sva #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .SHOW_CYCLES(0)
) u_fifo_sva (.*);
