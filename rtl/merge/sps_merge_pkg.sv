// =============================================================================
// sps_merge_pkg.sv : merge and slot manager internal types
// =============================================================================

package sps_merge_pkg;

  import sps_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RUN_COUNT_W = 4;
  localparam int unsigned CLAIM_W = SLOT_W + 1;
  localparam int unsigned REL_W = SEQ_W + 1;
  localparam int unsigned LAP_WORD_W = 2 * SLOT_WORD_BITS;
  localparam int unsigned CREDIT_W = $clog2(DEC_QUEUE_DEPTH + 1);

  // ===========================================================================
  // Events inside the merge
  // ===========================================================================

  typedef enum logic [1:0] {
    EV_NONE    = 2'd0,
    EV_PACKET  = 2'd1,
    EV_COMMAND = 2'd2,
    EV_FREE    = 2'd3
  } event_kind_e;

  // One admitted event, as it enters the state pipeline
  typedef struct packed {
    event_kind_e             kind;
    logic                    hit;
    logic [FLOW_W-1:0] flow;
    logic                    leg;
    logic [SEQ_W-1:0]        seq;
    logic [SSRC_W-1:0]       ssrc;
    flow_cmd_e               cmd;
    logic [TIME_W-1:0]       stamp;
    logic [EXT_W-1:0]        free_ext;
    logic                    free_advance;
    logic                    free_word;
  } merge_event_t;

  // Fields that only travel to the decision
  typedef struct packed {
    event_kind_e             kind;
    flow_cmd_e               cmd;
    logic                    hit;
    logic                    leg;
    logic [FLOW_W-1:0] flow;
    logic [LEGBUF_AW-1:0]    buf_ptr;
    logic [LEN_W-1:0]        length;
    logic [TS_W-1:0]         timestamp;
    logic [TIME_W-1:0]       arrival;
  } carry_t;

  // ===========================================================================
  // Per-flow sequence state
  // ===========================================================================

  typedef struct packed {
    logic [SSRC_W-1:0]      ssrc;
    logic [SEQ_W-1:0]       first;
    logic [SEQ_W-1:0]       next;
    logic [RUN_COUNT_W-1:0] count;
    logic                   late;
  } run_t;

  // The window is kept relative to its base B. offset_rel is O - B, high_rel
  // is H - B (signed) and prev_rel is the previous offset minus the resync
  // point, all modulo 2^16.
  typedef struct packed {
    logic                            enabled;
    logic                            started;
    logic                            prev_valid;
    logic                            prev_differs;
    logic [SSRC_W-1:0]               ssrc;
    logic [SSRC_W-1:0]               prev_ssrc;
    logic [SEQ_W-1:0]                offset_rel;
    logic [SEQ_W-1:0]                high_rel;
    logic [SEQ_W-1:0]                prev_rel;
    logic [EXT_W-1:0]                base;
    logic [TIME_W-1:0]               resync_time;
    logic [NUM_LEGS-1:0]             seen_valid;
    logic [NUM_LEGS-1:0][TIME_W-1:0] seen_time;
    run_t [NUM_LEGS-1:0]             run;
  } flow_state_t;

  localparam int unsigned FLOW_STATE_W = $bits(flow_state_t);

  // Per-leg order accounting
  typedef struct packed {
    logic [NUM_LEGS-1:0]            valid;
    logic [NUM_LEGS-1:0][EXT_W-1:0] high;
  } leg_order_t;

  localparam int unsigned LEG_ORDER_W = $bits(leg_order_t);

  // Ring parameters kept by the merge
  typedef struct packed {
    logic [SLOT_W-1:0]     ring_base;
    logic [RING_LOG_W-1:0] ring_log;
  } ring_t;

  localparam int unsigned RING_W = $bits(ring_t);

  // ===========================================================================
  // Outcome of the sequence rules
  // ===========================================================================

  typedef enum logic [3:0] {
    OUT_NONE       = 4'd0,
    OUT_MISS       = 4'd1,
    OUT_DISABLED   = 4'd2,
    OUT_START      = 4'd3,
    OUT_STALE      = 4'd4,
    OUT_NEW_SSRC   = 4'd5,
    OUT_LATE       = 4'd6,
    OUT_TOO_FAR    = 4'd7,
    OUT_WINDOW     = 4'd8,
    OUT_RESYNC     = 4'd9,
    OUT_COMMAND    = 4'd10,
    OUT_FREE       = 4'd11,
    OUT_RESYNC_FAR = 4'd12,
    OUT_RESTART    = 4'd13
  } outcome_e;

  typedef struct packed {
    outcome_e         outcome;
    logic             claim;
    logic [EXT_W-1:0] ext;
    ring_t            ring;
  } rules_out_t;

  // ===========================================================================
  // Slot manager
  // ===========================================================================

  typedef enum logic [1:0] {
    SLOT_NONE      = 2'd0,
    SLOT_CLAIM     = 2'd1,
    SLOT_FREE_ONE  = 2'd2,
    SLOT_FREE_WORD = 2'd3
  } slot_op_e;

  typedef struct packed {
    logic accepted;
    logic duplicate;
    logic overrun;
    logic [SLOT_W-1:0] slot;
  } slot_result_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [SEQ_W-1:0] ring_size(input logic [RING_LOG_W-1:0] ring_log);
    return SEQ_W'(1) << ring_log;
  endfunction

  // Resync run length K, RESYNC_K held between 1 and the ring size
  function automatic logic [RUN_COUNT_W-1:0] run_length(input logic [RUN_COUNT_W-1:0] resync_k,
                                                        input logic [RING_LOG_W-1:0] ring_log);
    logic [SEQ_W-1:0] size;
    size = ring_size(ring_log);
    if (resync_k == '0) begin
      return RUN_COUNT_W'(1);
    end
    if (SEQ_W'(resync_k) > size) begin
      return RUN_COUNT_W'(size);
    end
    return resync_k;
  endfunction

endpackage
