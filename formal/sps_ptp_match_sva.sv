// =============================================================================
// sps_ptp_match_sva.sv : matcher pairing properties for simulation
// =============================================================================

module sps_ptp_match_sva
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
    input ptp_msg_t                     tx_msg_i,
    input logic                         sample_valid_o,
    input ptp_sample_t                  sample_o
);

  // ===========================================================================
  // Pairs seen at the inputs
  // ===========================================================================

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
      req_wait_q       <= 1'b0;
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

  // What each input cycle may give, LATENCY cycles later
  typedef struct packed {
    logic               sync;
    logic               delay;
    logic [EPOCH_W-1:0] epoch;
  } promise_t;

  promise_t               promise;
  promise_t [LATENCY-1:0] promise_q;

  always_comb begin
    promise = '0;
    if (completes) begin
      promise.sync  = 1'b1;
      promise.epoch = follow_pair ? sync_epoch_q : rx_msg_i.epoch;
    end else if (response_pair && synced_q && !flush) begin
      promise.delay = 1'b1;
      promise.epoch = req_epoch_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promise_q <= '0;
    end else begin
      promise_q <= {clear_i ? '0 : promise_q[LATENCY-2:0], promise};
    end
  end

  promise_t due;

  // A clear cancels every pair of an earlier cycle, down to the one due now
  always_comb begin
    due = promise_q[LATENCY-1];
    if (clear_i) begin
      due = '0;
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // A sync sample comes only from a Sync and a Follow_Up of equal sequence in
  // one epoch (or a one-step Sync), with that epoch; every such pair gives one
  a_match_sync_pair : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_o && (sample_o.kind == SAMPLE_SYNC) |-> due.sync && (sample_o.epoch == due.epoch));
  a_match_sync_given : assert property (@(posedge clk_i) disable iff (!rst_ni)
    due.sync |-> sample_valid_o && (sample_o.kind == SAMPLE_SYNC));

  // A delay sample comes only from a Delay_Req and its Delay_Resp of equal
  // sequence, with a sync sample of the same epoch before them
  a_match_delay_pair : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_o && (sample_o.kind == SAMPLE_DELAY) |-> due.delay
                                                          && (sample_o.epoch == due.epoch));

  // verilog_format: on

  logic unused_fields;

  assign unused_fields = ^{cfg_i.slave_port, rx_msg_i, tx_msg_i, sample_o};

endmodule

bind sps_ptp_match sps_ptp_match_sva u_match_sva (.*);
