// =============================================================================
// sps_ptp_match_props.sv : formal harness of the matcher pairing
// =============================================================================

module sps_ptp_match_props
  import sps_ptp_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input ptp_match_cfg_t               cfg_i,
    input logic                         clear_i,
    input logic           [EPOCH_W-1:0] epoch_i,
    input logic                         rx_valid_i,
    input ptp_msg_t                     rx_msg_i,
    input logic                         tx_valid_i,
    input ptp_msg_t                     tx_msg_i
);

  // ===========================================================================
  // Matcher under test
  // ===========================================================================

  logic              sample_valid;
  ptp_sample_t       sample;
  ptp_match_events_t events;

  sps_ptp_match u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .clear_i       (clear_i),
      .epoch_i       (epoch_i),
      .rx_valid_i    (rx_valid_i),
      .rx_msg_i      (rx_msg_i),
      .tx_valid_i    (tx_valid_i),
      .tx_msg_i      (tx_msg_i),
      .sample_valid_o(sample_valid),
      .sample_o      (sample),
      .events_o      (events)
  );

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
  // Pairs seen at the inputs
  // ===========================================================================

  // The harness pairs the messages by the rules of sequence and epoch alone.
  // What each input cycle may give leaves the matcher LATENCY cycles later.
  localparam int unsigned LATENCY = 9;
  localparam int unsigned SEQ_W = 16;
  localparam logic [31:0] BODY_NS_LIMIT = 32'd1_000_000_000;

  logic [EPOCH_W-1:0] previous_epoch_q;
  logic               sync_wait_q;
  logic [  SEQ_W-1:0] sync_seq_q;
  logic [EPOCH_W-1:0] sync_epoch_q;
  logic               req_wait_q;
  logic [  SEQ_W-1:0] req_seq_q;
  logic [EPOCH_W-1:0] req_epoch_q;
  logic               synced_q;

  logic               flush;
  logic               rx_accepted;
  logic               sync_current;
  logic               follow_pair;
  logic               response_pair;
  logic               completes;
  logic               req_current;

  assign flush = clear_i || (epoch_i != previous_epoch_q);
  assign rx_accepted   = rx_valid_i && (rx_msg_i.domain == cfg_i.domain)
                      && (rx_msg_i.source_port == cfg_i.parent_port);
  assign sync_current  = rx_accepted && (rx_msg_i.msg_type == MSG_SYNC)
                      && (rx_msg_i.epoch == epoch_i);
  assign follow_pair   = rx_accepted && (rx_msg_i.msg_type == MSG_FOLLOW_UP)
                      && sync_wait_q && !flush && (rx_msg_i.seq_id == sync_seq_q);
  assign response_pair = rx_accepted && (rx_msg_i.msg_type == MSG_DELAY_RESP)
                      && req_wait_q && !flush && (rx_msg_i.seq_id == req_seq_q)
                      && (rx_msg_i.requesting_port == cfg_i.own_port);
  assign completes     = ((sync_current && !rx_msg_i.two_step) || follow_pair)
                      && (rx_msg_i.body_ns < BODY_NS_LIMIT);
  assign req_current   = tx_valid_i && (tx_msg_i.msg_type == MSG_DELAY_REQ)
                      && (tx_msg_i.domain == cfg_i.domain) && (tx_msg_i.epoch == epoch_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_epoch_q <= '0;
      sync_wait_q      <= 1'b0;
      sync_seq_q       <= '0;
      sync_epoch_q     <= '0;
      req_wait_q       <= 1'b0;
      req_seq_q        <= '0;
      req_epoch_q      <= '0;
      synced_q         <= 1'b0;
    end else begin
      previous_epoch_q <= epoch_i;
      if (sync_current) begin
        sync_wait_q  <= rx_msg_i.two_step;
        sync_seq_q   <= rx_msg_i.seq_id;
        sync_epoch_q <= rx_msg_i.epoch;
      end else if (flush || follow_pair) begin
        sync_wait_q <= 1'b0;
      end
      if (req_current) begin
        req_wait_q  <= 1'b1;
        req_seq_q   <= tx_msg_i.seq_id;
        req_epoch_q <= tx_msg_i.epoch;
      end else if (flush || response_pair) begin
        req_wait_q <= 1'b0;
      end
      if (completes) begin
        synced_q <= 1'b1;
      end else if (flush) begin
        synced_q <= 1'b0;
      end
    end
  end

  logic [LATENCY-1:0]              sync_due_q;
  logic [LATENCY-1:0]              delay_due_q;
  logic [LATENCY-1:0][EPOCH_W-1:0] epoch_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_due_q  <= '0;
      delay_due_q <= '0;
      epoch_due_q <= '0;
    end else begin
      sync_due_q <= {clear_i ? '0 : sync_due_q[LATENCY-2:0], completes};
      delay_due_q <= {clear_i ? '0 : delay_due_q[LATENCY-2:0], response_pair && synced_q};
      epoch_due_q <= {
        epoch_due_q[LATENCY-2:0],
        follow_pair ? sync_epoch_q : (completes ? rx_msg_i.epoch : req_epoch_q)
      };
    end
  end

  logic               sync_due;
  logic               delay_due;
  logic [EPOCH_W-1:0] epoch_due;
  logic               sync_out;
  logic               delay_out;

  // A clear cancels every pair of an earlier cycle, down to the one due now
  assign sync_due  = sync_due_q[LATENCY-1] && !clear_i;
  assign delay_due = delay_due_q[LATENCY-1] && !clear_i;
  assign epoch_due = epoch_due_q[LATENCY-1];
  assign sync_out  = sample_valid && (sample.kind == SAMPLE_SYNC);
  assign delay_out = sample_valid && (sample.kind == SAMPLE_DELAY);

  // The matcher's waiting messages are the harness's of one cycle before, and
  // its last sync sample, six cycles behind, implies a sync completion
  localparam int unsigned LAST_LAG = 6;

  logic                seen_sync_wait_q;
  logic [   SEQ_W-1:0] seen_sync_seq_q;
  logic [ EPOCH_W-1:0] seen_sync_epoch_q;
  logic                seen_req_wait_q;
  logic [   SEQ_W-1:0] seen_req_seq_q;
  logic [ EPOCH_W-1:0] seen_req_epoch_q;
  logic [LAST_LAG-1:0] synced_lag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_sync_wait_q  <= 1'b0;
      seen_sync_seq_q   <= '0;
      seen_sync_epoch_q <= '0;
      seen_req_wait_q   <= 1'b0;
      seen_req_seq_q    <= '0;
      seen_req_epoch_q  <= '0;
      synced_lag_q      <= '0;
    end else begin
      seen_sync_wait_q  <= sync_wait_q;
      seen_sync_seq_q   <= sync_seq_q;
      seen_sync_epoch_q <= sync_epoch_q;
      seen_req_wait_q   <= req_wait_q;
      seen_req_seq_q    <= req_seq_q;
      seen_req_epoch_q  <= req_epoch_q;
      synced_lag_q      <= {synced_lag_q[LAST_LAG-2:0], synced_q};
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // A sync sample comes only from a one-step Sync, or a Sync and a Follow_Up
  // of equal sequence with no step or clear between, and carries that epoch
  a_match_sync_pair : assert property (@(posedge clk_i)
    !rst_ni || !sync_out || (sync_due && (sample.epoch == epoch_due)));

  // Every such pair gives its sample
  a_match_sync_given : assert property (@(posedge clk_i)
    !rst_ni || !sync_due || sync_out);

  // A delay sample comes only from a Delay_Req and its Delay_Resp of equal
  // sequence, with a sync sample of the same epoch before them
  a_match_delay_pair : assert property (@(posedge clk_i)
    !rst_ni || !delay_out || (delay_due && (sample.epoch == epoch_due)));

  // Invariants that close the induction
  a_match_sync_wait : assert property (@(posedge clk_i)
    !rst_ni || ((u_dut.sync_wait_q == seen_sync_wait_q)
                && (!seen_sync_wait_q || ((u_dut.sync_seq_q == seen_sync_seq_q)
                                          && (u_dut.sync_epoch_q == seen_sync_epoch_q)))));
  a_match_req_wait : assert property (@(posedge clk_i)
    !rst_ni || ((u_dut.req_wait_q == seen_req_wait_q)
                && (!seen_req_wait_q || ((u_dut.req_seq_q == seen_req_seq_q)
                                         && (u_dut.req_epoch_q == seen_req_epoch_q)))));
  a_match_last_sync : assert property (@(posedge clk_i)
    !rst_ni || !u_dut.last_valid_q || synced_lag_q[LAST_LAG-1]);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_match_two_step : cover property (@(posedge clk_i)
    rst_ni && sync_out && $past(follow_pair, LATENCY));
  c_match_delay : cover property (@(posedge clk_i)
    rst_ni && delay_out && !sample.far);
  c_match_far_sync : cover property (@(posedge clk_i)
    rst_ni && sync_out && sample.far);

  // verilog_format: on

endmodule
