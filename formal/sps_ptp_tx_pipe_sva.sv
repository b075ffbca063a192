// =============================================================================
// sps_ptp_tx_pipe_sva.sv : transmit pipeline properties for simulation
// =============================================================================

module sps_ptp_tx_pipe_sva #(
    parameter int unsigned                 PAYLOAD_W     = 8,
    parameter logic        [PAYLOAD_W-1:0] ABORT_PAYLOAD = '0
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 s_valid_i,
    input logic                 s_ready_o,
    input logic                 s_last_i,
    input logic [PAYLOAD_W-1:0] s_payload_i,
    input logic                 m_valid_o,
    input logic                 m_ready_i,
    input logic                 m_last_o,
    input logic [PAYLOAD_W-1:0] m_payload_o,
    input logic                 drop_done_o
);

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  // Beats kept after the reset drop, with the cycle they were taken in. The
  // abort beat enters the queue first.
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned CYCLE_W = 32;

  logic               accept;
  logic               store;
  logic               transfer;
  logic               advance;
  logic               dropping_q;
  logic               shown_q;
  logic               armed_q;
  logic               ready_before_q;
  logic               drop_due_q;
  logic [CYCLE_W-1:0] cycle_q;
  logic [PAYLOAD_W:0] model_q        [DEPTH];
  logic [CYCLE_W-1:0] taken_q        [DEPTH];
  logic [  PTR_W-1:0] head_q;
  logic [  PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] fill_q;

  assign accept   = s_valid_i && s_ready_o;
  assign store    = accept && !dropping_q;
  assign transfer = m_valid_o && m_ready_i;
  assign advance  = !m_valid_o || m_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q     <= 1'b1;
      shown_q        <= 1'b0;
      armed_q        <= 1'b0;
      ready_before_q <= 1'b0;
      drop_due_q     <= 1'b0;
      cycle_q        <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      fill_q         <= '0;
    end else begin
      cycle_q        <= cycle_q + 1'b1;
      armed_q        <= 1'b1;
      ready_before_q <= m_ready_i;
      drop_due_q     <= accept && dropping_q && s_last_i;
      if (accept && s_last_i) begin
        dropping_q <= 1'b0;
      end
      if (store) begin
        model_q[tail_q] <= {s_last_i, s_payload_i};
        taken_q[tail_q] <= cycle_q;
        tail_q          <= tail_q + 1'b1;
      end
      if (transfer && shown_q) begin
        head_q <= head_q + 1'b1;
      end
      if (transfer) begin
        shown_q <= 1'b1;
      end
      fill_q <= fill_q + COUNT_W'(store) - COUNT_W'(transfer && shown_q);
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // The first output is the abort beat
  a_pipe_abort_first : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (m_valid_o && !shown_q) |-> ({m_last_o, m_payload_o} == {1'b1, ABORT_PAYLOAD}))
    else $error("assertion a_pipe_abort_first failed");

  // Order, nothing lost, duplicated or changed
  a_pipe_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (m_valid_o && shown_q) |-> ((fill_q != '0) && ({m_last_o, m_payload_o} == model_q[head_q])))
    else $error("assertion a_pipe_order failed");

  // Never shown before two cycles, and after exactly two when the output
  // was ready in the cycle it was taken and the next
  a_pipe_latency_min : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (m_valid_o && shown_q) |-> (cycle_q >= taken_q[head_q] + 2))
    else $error("assertion a_pipe_latency_min failed");
  a_pipe_latency_exact : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (store && advance) ##1 advance |=> (m_valid_o && ({m_last_o, m_payload_o} == $past({s_last_i, s_payload_i}, 2))))
    else $error("assertion a_pipe_latency_exact failed");

  // Output held while it waits for tready
  a_pipe_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (m_valid_o && !m_ready_i) |=> (m_valid_o && $stable({m_last_o, m_payload_o})))
    else $error("assertion a_pipe_stable failed");

  // Bounded depth: at most three beats inside, counting the abort beat
  a_pipe_depth : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(fill_q) + 32'(!shown_q && m_valid_o)) <= 3)
    else $error("assertion a_pipe_depth failed");

  // Input ready is the output ready of the cycle before
  a_pipe_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    armed_q |-> (s_ready_o == ready_before_q))
    else $error("assertion a_pipe_ready failed");

  // One count for the frame dropped after reset
  a_pipe_drop_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_done_o == drop_due_q)
    else $error("assertion a_pipe_drop_count failed");

  // verilog_format: on

endmodule

bind sps_ptp_tx_pipe sps_ptp_tx_pipe_sva #(
    .PAYLOAD_W    (PAYLOAD_W),
    .ABORT_PAYLOAD(ABORT_PAYLOAD)
) u_pipe_sva (.*);
