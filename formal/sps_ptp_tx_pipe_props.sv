// =============================================================================
// sps_ptp_tx_pipe_props.sv : formal harness of the transmit pipeline
// =============================================================================

module sps_ptp_tx_pipe_props #(
    parameter int unsigned PAYLOAD_W = 3
) (
    input logic                 clk_i,
    input logic                 s_valid_i,
    input logic                 s_last_i,
    input logic [PAYLOAD_W-1:0] s_payload_i,
    input logic                 m_ready_i,
    input logic                 track_i
);

  // ===========================================================================
  // Pipeline under test
  // ===========================================================================

  localparam logic [PAYLOAD_W-1:0] ABORT_PAYLOAD = '1;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned AGE_W = 3;

  logic                 rst_ni;
  logic                 s_ready;
  logic                 m_valid;
  logic                 m_last;
  logic [PAYLOAD_W-1:0] m_payload;
  logic                 mid_last;
  logic [PAYLOAD_W-1:0] mid_payload;
  logic                 load;
  logic                 drop_done;

  sps_ptp_tx_pipe #(
      .PAYLOAD_W    (PAYLOAD_W),
      .ABORT_PAYLOAD(ABORT_PAYLOAD)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_valid_i    (s_valid_i),
      .s_ready_o    (s_ready),
      .s_last_i     (s_last_i),
      .s_payload_i  (s_payload_i),
      .m_valid_o    (m_valid),
      .m_ready_i    (m_ready_i),
      .m_last_o     (m_last),
      .m_payload_o  (m_payload),
      .mid_last_o   (mid_last),
      .mid_payload_o(mid_payload),
      .load_o       (load),
      .drop_done_o  (drop_done)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_ni = !first_q;

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Beats inside, counting the abort beat, and one stored beat chosen
  // freely, followed to the output with the beats ahead of it counted down
  logic                 accept;
  logic                 store;
  logic                 transfer;
  logic                 advance;
  logic                 start;
  logic                 dropping_q;
  logic                 abort_due_q;
  logic                 hidden_q;
  logic [  COUNT_W-1:0] fill_q;
  logic                 shown_q;
  logic                 tracking_q;
  logic                 tracked_out_q;
  logic                 tracked_last_q;
  logic [PAYLOAD_W-1:0] tracked_q;
  logic [  COUNT_W-1:0] ahead_q;
  logic [    AGE_W-1:0] age_q;

  assign accept   = s_valid_i && s_ready;
  assign store    = accept && !dropping_q;
  assign transfer = m_valid && m_ready_i;
  assign advance  = !m_valid || m_ready_i;
  assign start    = store && track_i && !tracking_q && !tracked_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q     <= 1'b1;
      abort_due_q    <= 1'b1;
      hidden_q       <= 1'b0;
      fill_q         <= '0;
      shown_q        <= 1'b0;
      tracking_q     <= 1'b0;
      tracked_out_q  <= 1'b0;
      tracked_last_q <= 1'b0;
      tracked_q      <= '0;
      ahead_q        <= '0;
      age_q          <= '0;
    end else begin
      if (accept && s_last_i) begin
        dropping_q <= 1'b0;
      end
      abort_due_q <= 1'b0;
      hidden_q    <= (fill_q != '0) && !m_valid;
      fill_q      <= fill_q + COUNT_W'(store) + COUNT_W'(abort_due_q) - COUNT_W'(transfer);
      if (transfer) begin
        shown_q <= 1'b1;
      end
      if (start) begin
        tracking_q     <= 1'b1;
        tracked_q      <= s_payload_i;
        tracked_last_q <= s_last_i;
        ahead_q        <= fill_q + COUNT_W'(abort_due_q) - COUNT_W'(transfer);
        age_q          <= '0;
      end else if (tracking_q) begin
        age_q <= (age_q == '1) ? age_q : age_q + 1'b1;
        if (transfer && (ahead_q == '0)) begin
          tracking_q    <= 1'b0;
          tracked_out_q <= 1'b1;
        end else if (transfer) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // Histories for latency, stability and the ready rule
  logic                 armed_q;
  logic                 ready_before_q;
  logic                 hold_q;
  logic                 held_last_q;
  logic [PAYLOAD_W-1:0] held_q;
  logic                 sent1_q;
  logic                 sent2_q;
  logic                 sent1_last_q;
  logic                 sent2_last_q;
  logic [PAYLOAD_W-1:0] sent1_q_payload;
  logic [PAYLOAD_W-1:0] sent2_q_payload;
  logic                 drop_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q         <= 1'b0;
      ready_before_q  <= 1'b0;
      hold_q          <= 1'b0;
      held_last_q     <= 1'b0;
      held_q          <= '0;
      sent1_q         <= 1'b0;
      sent2_q         <= 1'b0;
      sent1_last_q    <= 1'b0;
      sent2_last_q    <= 1'b0;
      sent1_q_payload <= '0;
      sent2_q_payload <= '0;
      drop_due_q      <= 1'b0;
    end else begin
      armed_q         <= 1'b1;
      ready_before_q  <= m_ready_i;
      hold_q          <= m_valid && !m_ready_i;
      held_last_q     <= m_last;
      held_q          <= m_payload;
      sent1_q         <= store && advance;
      sent1_last_q    <= s_last_i;
      sent1_q_payload <= s_payload_i;
      sent2_q         <= sent1_q && advance;
      sent2_last_q    <= sent1_last_q;
      sent2_q_payload <= sent1_q_payload;
      drop_due_q      <= accept && dropping_q && s_last_i;
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // In reset neither side transfers
  a_tx_reset_quiet : assert property (@(posedge clk_i)
    rst_ni || (!s_ready && !m_valid));

  // The first output is the abort beat
  a_tx_abort_first : assert property (@(posedge clk_i)
    !rst_ni || !m_valid || shown_q || (m_last && (m_payload == ABORT_PAYLOAD)));

  // Beat order, nothing lost, duplicated or changed, and never shown before
  // two cycles: the tracked beat is the one at the output once none is
  // ahead of it
  a_tx_order : assert property (@(posedge clk_i)
    !rst_ni || !(tracking_q && (ahead_q == '0) && m_valid)
    || ((m_payload == tracked_q) && (m_last == tracked_last_q) && (age_q >= 3'd1)));
  a_tx_from_inside : assert property (@(posedge clk_i)
    !rst_ni || !m_valid || (fill_q != '0));

  // Fixed latency: a beat taken with the output free in that cycle and the
  // next is at the output two cycles after it was taken
  a_tx_latency : assert property (@(posedge clk_i)
    !rst_ni || !sent2_q
    || (m_valid && (m_payload == sent2_q_payload) && (m_last == sent2_last_q)));

  // Output held while it waits for tready
  a_tx_stable : assert property (@(posedge clk_i)
    !rst_ni || !hold_q || (m_valid && (m_payload == held_q) && (m_last == held_last_q)));

  // Bounded depth: three beats at most, and a beat inside reaches the
  // output within a cycle
  a_tx_depth : assert property (@(posedge clk_i)
    !rst_ni || (fill_q <= 3'd3));
  a_tx_shown : assert property (@(posedge clk_i)
    !rst_ni || !hidden_q || (fill_q == '0) || m_valid);

  // Input ready is the output ready of the cycle before
  a_tx_ready : assert property (@(posedge clk_i)
    !rst_ni || !armed_q || (s_ready == ready_before_q));

  // The frame dropped after reset is counted once, in the next cycle
  a_tx_drop_count : assert property (@(posedge clk_i)
    !rst_ni || (drop_done == drop_due_q));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_tx_full : cover property (@(posedge clk_i)
    rst_ni && (fill_q == 3'd3) && transfer);
  c_tx_tracked_after_stall : cover property (@(posedge clk_i)
    rst_ni && tracking_q && (ahead_q == '0) && transfer && (age_q == 3'd4));
  c_tx_frame_after_drop : cover property (@(posedge clk_i)
    rst_ni && shown_q && transfer && m_last && !dropping_q);

  // verilog_format: on

  logic unused_mid;

  assign unused_mid = ^{mid_last, mid_payload, load};

endmodule
