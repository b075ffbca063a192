// =============================================================================
// sps_counter_bank_sva.sv : counter bank properties for simulation
// =============================================================================

module sps_counter_bank_sva
  import sps_pkg::*;
#(
    parameter  int unsigned ROWS     = 512,
    parameter  int unsigned COUNTERS = 4,
    parameter  int unsigned INC_W    = 16,
    localparam int unsigned ROW_W    = $clog2(ROWS),
    localparam int unsigned INDEX_W  = (COUNTERS > 1) ? $clog2(COUNTERS) : 1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           event_valid_i,
    input logic [   ROW_W-1:0]            event_row_i,
    input logic [COUNTERS-1:0][INC_W-1:0] event_inc_i,
    input logic                           read_valid_i,
    input logic                           read_ready_o,
    input logic [   ROW_W-1:0]            read_row_i,
    input logic [ INDEX_W-1:0]            read_index_i,
    input logic                           read_clear_i,
    input logic                           read_done_o,
    input logic [   CNT_W-1:0]            read_data_o,
    input logic                           init_done_o
);

  // ===========================================================================
  // Reference counters
  // ===========================================================================

  // An event enters the bank one cycle after it is presented and is ordered
  // after a read taken in that cycle
  localparam int unsigned READ_CYCLES = 2;

  typedef logic [COUNTERS-1:0][CNT_W-1:0] row_t;

  row_t                              model_q        [ROWS];
  logic                              entered_q;
  logic [      ROW_W-1:0]            entered_row_q;
  logic [   COUNTERS-1:0][INC_W-1:0] entered_inc_q;
  logic                              entered_prev_q;
  logic                              read_take;
  logic [READ_CYCLES-1:0]            read_pipe_q;
  logic [READ_CYCLES-1:0][CNT_W-1:0] expect_pipe_q;

  assign read_take = read_valid_i && read_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q      <= 1'b0;
      entered_prev_q <= 1'b0;
      read_pipe_q    <= '0;
    end else begin
      entered_q      <= event_valid_i && (event_inc_i != '0) && init_done_o;
      entered_prev_q <= entered_q;
      read_pipe_q    <= {read_pipe_q[READ_CYCLES-2:0], read_take};
    end
  end

  always_ff @(posedge clk_i) begin
    entered_row_q <= event_row_i;
    entered_inc_q <= event_inc_i;
    expect_pipe_q <= {expect_pipe_q[READ_CYCLES-2:0], model_q[read_row_i][read_index_i]};

    if (!init_done_o) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        model_q[row] <= '0;
      end
    end else begin
      if (read_take && read_clear_i) begin
        model_q[read_row_i][read_index_i] <= '0;
      end
      if (entered_q) begin
        for (int unsigned i = 0; i < COUNTERS; i++) begin
          if (read_take && read_clear_i && (read_row_i == entered_row_q)
              && (read_index_i == INDEX_W'(i))) begin
            model_q[entered_row_q][i] <= CNT_W'(entered_inc_q[i]);
          end else begin
            model_q[entered_row_q][i] <= model_q[entered_row_q][i] + CNT_W'(entered_inc_q[i]);
          end
        end
      end
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  a_bank_read_value : assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_done_o |-> read_data_o == expect_pipe_q[READ_CYCLES-1]);
  a_bank_read_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_done_o == read_pipe_q[READ_CYCLES-1]);
  a_bank_read_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_done_o && !entered_prev_q |-> read_ready_o);

  // verilog_format: on

endmodule

bind sps_counter_bank sps_counter_bank_sva #(
    .ROWS    (ROWS),
    .COUNTERS(COUNTERS),
    .INC_W   (INC_W)
) u_counter_bank_sva (.*);
