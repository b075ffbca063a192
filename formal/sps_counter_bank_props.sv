// =============================================================================
// sps_counter_bank_props.sv : formal harness of the counter bank
// =============================================================================

module sps_counter_bank_props
  import sps_pkg::*;
#(
    parameter  int unsigned ROWS     = 4,
    parameter  int unsigned COUNTERS = 2,
    parameter  int unsigned INC_W    = 2,
    localparam int unsigned ROW_W    = $clog2(ROWS),
    localparam int unsigned INDEX_W  = (COUNTERS > 1) ? $clog2(COUNTERS) : 1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           event_valid_i,
    input logic [   ROW_W-1:0]            event_row_i,
    input logic [COUNTERS-1:0][INC_W-1:0] event_inc_i,
    input logic                           read_valid_i,
    input logic [   ROW_W-1:0]            read_row_i,
    input logic [ INDEX_W-1:0]            read_index_i,
    input logic                           read_clear_i
);

  // ===========================================================================
  // Counter bank under test
  // ===========================================================================

  localparam int unsigned READ_CYCLES = 2;

  logic             read_ready;
  logic             read_done;
  logic [CNT_W-1:0] read_data;
  logic             init_done;

  sps_counter_bank #(
      .ROWS    (ROWS),
      .COUNTERS(COUNTERS),
      .INC_W   (INC_W)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_valid_i(event_valid_i),
      .event_row_i  (event_row_i),
      .event_inc_i  (event_inc_i),
      .read_valid_i (read_valid_i),
      .read_ready_o (read_ready),
      .read_row_i   (read_row_i),
      .read_index_i (read_index_i),
      .read_clear_i (read_clear_i),
      .read_done_o  (read_done),
      .read_data_o  (read_data),
      .init_done_o  (init_done)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // A read request is held, unchanged, until it is taken
  logic               read_wait_q;
  logic [  ROW_W-1:0] read_row_q;
  logic [INDEX_W-1:0] read_index_q;
  logic               read_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q  <= 1'b0;
      read_row_q   <= '0;
      read_index_q <= '0;
      read_clear_q <= 1'b0;
    end else begin
      read_wait_q  <= read_valid_i && !read_ready;
      read_row_q   <= read_row_i;
      read_index_q <= read_index_i;
      read_clear_q <= read_clear_i;
    end
  end

  always_comb begin
    assume (rst_ni == !first_q);
    assume (32'(read_index_i) < COUNTERS);
    assume (!read_wait_q || read_valid_i && ({read_row_i, read_index_i, read_clear_i}
                                             == {read_row_q, read_index_q, read_clear_q}));
  end

  // ===========================================================================
  // Tracked counter
  // ===========================================================================

  // One counter, chosen freely, is counted by the model. An event enters the
  // bank one cycle after it is presented, and in that cycle it is ordered
  // after a read that is taken: the read returns the count without it, and a
  // clear leaves just that event.
  logic [  ROW_W-1:0] track_row_q;
  logic [INDEX_W-1:0] track_index_q;

  always_ff @(posedge clk_i) begin
    track_row_q   <= track_row_q;
    track_index_q <= track_index_q;
  end

  logic                              entered_q;
  logic [      ROW_W-1:0]            entered_row_q;
  logic [   COUNTERS-1:0][INC_W-1:0] entered_inc_q;
  logic                              entered_prev_q;
  logic [      CNT_W-1:0]            model_q;
  logic [      CNT_W-1:0]            added;
  logic                              read_take;
  logic                              read_tracked;
  logic [READ_CYCLES-1:0]            read_pipe_q;
  logic [READ_CYCLES-1:0]            tracked_pipe_q;
  logic [READ_CYCLES-1:0][CNT_W-1:0] expect_pipe_q;

  assign read_take = read_valid_i && read_ready;
  assign read_tracked = read_take && (read_row_i == track_row_q) && (read_index_i == track_index_q);
  assign added        = (entered_q && (entered_row_q == track_row_q))
                      ? CNT_W'(entered_inc_q[track_index_q]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q      <= 1'b0;
      entered_row_q  <= '0;
      entered_inc_q  <= '0;
      entered_prev_q <= 1'b0;
      model_q        <= '0;
      read_pipe_q    <= '0;
      tracked_pipe_q <= '0;
      expect_pipe_q  <= '0;
    end else begin
      entered_q      <= event_valid_i && (event_inc_i != '0) && init_done;
      entered_row_q  <= event_row_i;
      entered_inc_q  <= event_inc_i;
      entered_prev_q <= entered_q;

      if (read_tracked && read_clear_i) begin
        model_q <= added;
      end else begin
        model_q <= model_q + added;
      end

      read_pipe_q    <= {read_pipe_q[READ_CYCLES-2:0], read_take};
      tracked_pipe_q <= {tracked_pipe_q[READ_CYCLES-2:0], read_tracked};
      expect_pipe_q  <= {expect_pipe_q[READ_CYCLES-2:0], model_q};
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // No increment is lost or counted twice across reads, clears, deferral and
  // forwarding: a read of the tracked counter returns the model count
  a_bank_read_value : assert property (@(posedge clk_i)
    !rst_ni || !tracked_pipe_q[READ_CYCLES-1] || (read_data == expect_pipe_q[READ_CYCLES-1]));

  // Every read taken is answered once, two cycles later
  a_bank_read_done : assert property (@(posedge clk_i)
    !rst_ni || (read_done == read_pipe_q[READ_CYCLES-1]));

  // A read waits only behind an event deferred by the previous read, so it
  // is taken in any cycle that follows a cycle without an event
  a_bank_read_ready : assert property (@(posedge clk_i)
    !rst_ni || !init_done || entered_prev_q || read_ready);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_bank_clear_with_event : cover property (@(posedge clk_i)
    rst_ni && read_tracked && read_clear_i && (added != '0));
  c_bank_read_after_event : cover property (@(posedge clk_i)
    rst_ni && read_tracked && (model_q == CNT_W'(5)) && $past(added != '0));
  c_bank_read_after_defer : cover property (@(posedge clk_i)
    rst_ni && read_tracked && $past(u_dut.defer_valid_q && (u_dut.defer_row_q == track_row_q)));

  // verilog_format: on

endmodule
