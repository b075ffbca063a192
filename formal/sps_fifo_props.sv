// =============================================================================
// sps_fifo_props.sv : formal harness of the flop and RAM FIFOs
// =============================================================================

module sps_fifo_props #(
    parameter  bit          RAM_FIFO = 1'b0,
    parameter  int unsigned DEPTH    = 3,
    parameter  int unsigned WIDTH    = 4,
    localparam int unsigned COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic [WIDTH-1:0] push_data_i,
    input logic             pop_ready_i,
    input logic             track_i
);

  // ===========================================================================
  // FIFO under test
  // ===========================================================================

  // Cycles a stored entry may wait before it shows at the output
  localparam int unsigned SHOW_CYCLES = RAM_FIFO ? 2 : 0;

  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  if (RAM_FIFO) begin : g_ram_fifo
    sps_ram_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid_i),
        .push_data_i (push_data_i),
        .push_ready_o(push_ready),
        .pop_valid_o (pop_valid),
        .pop_data_o  (pop_data),
        .pop_ready_i (pop_ready_i),
        .count_o     (count)
    );
  end else begin : g_fifo
    sps_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid_i),
        .push_data_i (push_data_i),
        .push_ready_o(push_ready),
        .pop_valid_o (pop_valid),
        .pop_data_o  (pop_data),
        .pop_ready_i (pop_ready_i),
        .count_o     (count)
    );
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // ===========================================================================
  // Tracked entry
  // ===========================================================================

  // One pushed entry, chosen freely, is followed to the output. The entries
  // ahead of it are counted down as they leave, so it must be the entry
  // popped when none is left ahead, with its own data.
  logic               push;
  logic               pop;
  logic               start;
  logic               leave;
  logic [COUNT_W-1:0] fill_q;
  logic               tracking_q;
  logic               tracked_out_q;
  logic [  WIDTH-1:0] tracked_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [        1:0] hidden_q;
  logic               deep_q;

  assign push  = push_valid_i && push_ready;
  assign pop   = pop_valid && pop_ready_i;
  assign start = push && track_i && !tracking_q && !tracked_out_q;
  assign leave = pop && tracking_q && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q        <= '0;
      tracking_q    <= 1'b0;
      tracked_out_q <= 1'b0;
      tracked_q     <= '0;
      ahead_q       <= '0;
      hidden_q      <= '0;
      deep_q        <= 1'b0;
    end else begin
      fill_q <= fill_q + COUNT_W'(push) - COUNT_W'(pop);

      if (start) begin
        tracking_q <= 1'b1;
        tracked_q  <= push_data_i;
        ahead_q    <= fill_q - COUNT_W'(pop);
        deep_q     <= (32'(fill_q - COUNT_W'(pop)) == DEPTH - 1);
      end else if (leave) begin
        tracking_q    <= 1'b0;
        tracked_out_q <= 1'b1;
      end else if (pop && tracking_q) begin
        ahead_q <= ahead_q - 1'b1;
      end

      if ((fill_q != '0) && !pop_valid) begin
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

  // Order, nothing lost, duplicated or changed: the tracked entry leaves in
  // its turn with its data
  a_fifo_order : assert property (@(posedge clk_i)
    !rst_ni || !leave || (pop_data == tracked_q));

  // Occupancy and flow control follow the entries inside
  a_fifo_count : assert property (@(posedge clk_i)
    !rst_ni || (count == fill_q));
  a_fifo_push_ready : assert property (@(posedge clk_i)
    !rst_ni || (push_ready == (32'(fill_q) < DEPTH)));
  a_fifo_pop_valid : assert property (@(posedge clk_i)
    !rst_ni || !pop_valid || (fill_q != '0));

  // Progress: a stored entry shows at the output within SHOW_CYCLES
  a_fifo_shown : assert property (@(posedge clk_i)
    !rst_ni || (32'(hidden_q) <= SHOW_CYCLES));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_fifo_leave_full : cover property (@(posedge clk_i)
    rst_ni && leave && (32'(fill_q) == DEPTH));
  c_fifo_leave_deep : cover property (@(posedge clk_i)
    rst_ni && leave && deep_q);
  c_fifo_push_pop_one : cover property (@(posedge clk_i)
    rst_ni && push && pop && (fill_q == COUNT_W'(1)));

  // verilog_format: on

endmodule
