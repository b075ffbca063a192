// =============================================================================
// sps_playout_pkg.sv : playout internal types
// =============================================================================

package sps_playout_pkg;

  import sps_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Timer keys are the low KEY_W bits of a deadline, compared serially. An
  // armed deadline lies less than 2^33 ns ahead of now (map limit below 2^32,
  // delay below 2^30), far inside the 2^39 ns that serial order allows.
  localparam int unsigned KEY_W = 40;

  // Stored deadlines are compared serially with now, so a packet may wait up
  // to 2^47 ns past its deadline for a credit.
  localparam int unsigned DEADLINE_W = 48;

  localparam int unsigned BIT_W = 6;
  localparam int unsigned GROUP_BITS = 16;
  localparam int unsigned GROUPS = SLOT_WORDS / GROUP_BITS;
  localparam int unsigned STREAM_DEPTH = 16;
  localparam int unsigned FREE_DEPTH = 16;
  localparam int unsigned FREE_COUNT_W = $clog2(FREE_DEPTH + 1);
  localparam int unsigned FLUSHED_W = 7;

  // One credit per place of the shaper's regulator buffer, three at most
  localparam int unsigned CREDIT_W = 2;

  // ===========================================================================
  // Events from the time map
  // ===========================================================================

  typedef struct packed {
    logic              is_cmd;
    flow_cmd_e         cmd;
    logic [EXT_W-1:0]  ext_seq;
    logic [SLOT_W-1:0] slot;
    logic [LEN_W-1:0]  length;
    logic              start;
    logic              error;
  } stream_payload_t;

  localparam int unsigned STREAM_PAYLOAD_W = $bits(stream_payload_t);

  // ===========================================================================
  // Per-flow state
  // ===========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0]     ring_base;
    logic [RING_LOG_W-1:0] ring_log;
  } ring_t;

  localparam int unsigned RING_W = $bits(ring_t);

  typedef struct packed {
    logic                enabled;
    logic                started;
    logic [CREDIT_W-1:0] credits;
    logic [EXT_W-1:0]    pointer;
  } play_state_t;

  localparam int unsigned PLAY_STATE_W = $bits(play_state_t);

  typedef struct packed {
    logic [DEADLINE_W-1:0] deadline;
    logic [LEN_W-1:0]      length;
  } slot_meta_t;

  localparam int unsigned SLOT_META_W = $bits(slot_meta_t);

  // ===========================================================================
  // Play pipeline
  // ===========================================================================

  typedef enum logic [2:0] {
    OP_NONE      = 3'd0,
    OP_STORE     = 3'd1,
    OP_EVAL      = 3'd2,
    OP_ENABLE    = 3'd3,
    OP_DISABLE   = 3'd4,
    OP_FLUSH     = 3'd5,
    OP_FLUSH_END = 3'd6
  } op_e;

  typedef struct packed {
    op_e                     kind;
    logic [FLOW_W-1:0] flow;
    logic [CREDIT_W-1:0]     credits;
    logic [EXT_W-1:0]        seq;
    logic [SLOT_W-1:0]       slot;
    logic [LEN_W-1:0]        length;
    logic                    start;
    logic                    error;
    logic                    jump;
    logic [DEADLINE_W-1:0]   deadline;
  } op_t;

  // First present packet of a flow as one evaluation sees it
  typedef struct packed {
    logic                  valid;
    logic [SLOT_W-1:0]     offset;
    logic [EXT_W-1:0]      seq;
    logic [EXT_W-1:0]      seq_next;
    logic [SLOT_W-1:0]     slot;
    logic [LEN_W-1:0]      length;
    logic [DEADLINE_W-1:0] deadline;
    logic                  due;
  } candidate_t;

  // What one commit leaves for the operations behind it
  typedef struct packed {
    logic                    valid;
    logic [FLOW_W-1:0] flow;
    play_state_t             state;
    logic                    restart;
    logic                    stored;
    logic [EXT_W-1:0]        seq;
    logic [EXT_W-1:0]        seq_next;
    logic [SLOT_W-1:0]       slot;
    logic [LEN_W-1:0]        length;
    logic [DEADLINE_W-1:0]   deadline;
    logic                    due;
  } commit_t;

  // One operation as it moves down the play pipeline. The state is replaced
  // by every commit of the same flow ahead of it, and an evaluation records
  // the first packet stored behind its reads in other.
  typedef struct packed {
    logic              valid;
    op_t               op;
    play_state_t       state;
    ring_t             ring;
    logic              searched;
    logic [SLOT_W-1:0] slot_p;
    logic [EXT_W-1:0]  seq_next;
    logic              due;
    candidate_t        other;
  } stage_t;

  // ===========================================================================
  // Ring geometry
  // ===========================================================================

  function automatic logic [SLOT_W-1:0] ring_mask(input logic [RING_LOG_W-1:0] ring_log);
    return SLOT_W'((1 << ring_log) - 1);
  endfunction

  // Slots of the ring inside one 64-slot word
  function automatic logic [SLOT_WORD_BITS-1:0] ring_bits(input ring_t ring);
    logic [SLOT_WORD_BITS-1:0] field;
    if (ring.ring_log >= RING_LOG_W'(BIT_W)) begin
      return '1;
    end
    field = (64'd1 << (1 << ring.ring_log)) - 64'd1;
    return field << ring.ring_base[BIT_W-1:0];
  endfunction

  // Words that belong to the ring
  function automatic logic [SLOT_WORDS-1:0] ring_words(input ring_t ring);
    logic [SLOT_WORD_W-1:0] base;
    logic [SLOT_WORD_W-1:0] keep;
    logic [ SLOT_WORDS-1:0] words;
    base = ring.ring_base[SLOT_W-1:BIT_W];
    if (ring.ring_log > RING_LOG_W'(BIT_W)) begin
      keep = SLOT_WORD_W'('1 << (ring.ring_log - RING_LOG_W'(BIT_W)));
    end else begin
      keep = '1;
    end
    for (int unsigned i = 0; i < SLOT_WORDS; i++) begin
      words[i] = ((SLOT_WORD_W'(i) ^ base) & keep) == '0;
    end
    return words;
  endfunction

  // ===========================================================================
  // Priority encoders
  // ===========================================================================

  function automatic logic [BIT_W-1:0] first_bit64(input logic [SLOT_WORD_BITS-1:0] bits);
    logic [BIT_W-1:0] index;
    index = '0;
    for (int i = SLOT_WORD_BITS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = BIT_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [3:0] first_bit16(input logic [GROUP_BITS-1:0] bits);
    logic [3:0] index;
    index = '0;
    for (int i = GROUP_BITS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = 4'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [SLOT_WORD_W-1:0] first_bit256(input logic [SLOT_WORDS-1:0] bits);
    logic [SLOT_WORD_W-1:0] index;
    index = '0;
    for (int i = SLOT_WORDS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = SLOT_WORD_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [FLUSHED_W-1:0] count_bits64(input logic [SLOT_WORD_BITS-1:0] bits);
    logic [FLUSHED_W-1:0] count;
    count = '0;
    for (int i = 0; i < SLOT_WORD_BITS; i++) begin
      count = count + FLUSHED_W'(bits[i]);
    end
    return count;
  endfunction

  // ===========================================================================
  // Following the commits ahead
  // ===========================================================================

  function automatic stage_t follow(input stage_t stage, input commit_t last);
    stage_t              next;
    logic   [SLOT_W-1:0] offset;
    next = stage;
    offset = (last.seq[SLOT_W-1:0] - stage.state.pointer[SLOT_W-1:0]) &
        ring_mask(stage.ring.ring_log);
    if (last.valid && (last.flow == stage.op.flow)) begin
      next.state = last.state;
    end

    // A restart moves P under a search that started from the old P, so the
    // search is dropped and the restart's own evaluation follows it
    if (last.valid && last.restart && (last.flow == stage.op.flow)) begin
      next.searched = 1'b0;
    end
    if (next.searched && last.stored && (last.flow == stage.op.flow)
        && (!stage.other.valid || (offset < stage.other.offset))) begin
      next.other = '{
          valid: 1'b1,
          offset: offset,
          seq: last.seq,
          seq_next: last.seq_next,
          slot: last.slot,
          length: last.length,
          deadline: last.deadline,
          due: last.due
      };
    end
    return next;
  endfunction

  function automatic candidate_t first_of(input candidate_t a, input candidate_t b);
    if (!a.valid || (b.valid && (b.offset < a.offset))) begin
      return b;
    end
    return a;
  endfunction

endpackage
