// =============================================================================
// sps_pkg.sv : sizes, formats and inter-unit events
// =============================================================================

package sps_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NUM_LEGS        = 2;
  localparam int unsigned NUM_FLOWS       = 512;
  localparam int unsigned FLOW_W          = 9;
  localparam int unsigned NUM_SLOTS       = 16384;
  localparam int unsigned SLOT_W          = 14;
  localparam int unsigned SLOT_WORD_BITS  = 64;
  localparam int unsigned SLOT_WORDS      = NUM_SLOTS / SLOT_WORD_BITS;
  localparam int unsigned SLOT_WORD_W     = SLOT_W - 6;
  localparam int unsigned RING_LOG_W      = 4;
  localparam int unsigned MIN_RING_LOG    = 2;
  localparam int unsigned MAX_RING_LOG    = 14;
  localparam int unsigned SLOT_BYTES      = 2048;
  localparam int unsigned SLOT_SHIFT      = 11;

  // Stream and memory beats
  localparam int unsigned DATA_W          = 512;
  localparam int unsigned KEEP_W          = DATA_W / 8;
  localparam int unsigned BEAT_BYTES      = 64;
  localparam int unsigned BEAT_SHIFT      = 6;
  localparam int unsigned MAX_DGRAM_BYTES = 2048;
  localparam int unsigned MIN_DGRAM_BYTES = 40;
  localparam int unsigned LEN_W           = 12;
  localparam int unsigned BEATS_W         = 6;
  localparam int unsigned MAX_DGRAM_BEATS = MAX_DGRAM_BYTES / BEAT_BYTES;
  localparam int unsigned MAX_FRAME_BEATS = 33;

  // Leg buffer and descriptor queue, per leg
  localparam int unsigned LEGBUF_BEATS    = 512;
  localparam int unsigned LEGBUF_AW       = 9;
  localparam int unsigned DESC_FIFO_DEPTH = 256;

  // AXI4 master and AXI4-Lite slave
  localparam int unsigned AXI_ADDR_W      = 48;
  localparam int unsigned AXI_ID_W        = 4;
  localparam int unsigned AXIL_ADDR_W     = 16;
  localparam int unsigned AXIL_DATA_W     = 32;
  localparam int unsigned MAX_WRITES      = 128;
  localparam int unsigned MAX_READS       = 64;
  localparam int unsigned DEC_QUEUE_DEPTH = 32;
  localparam int unsigned EGRESS_FIFO_BEATS = 512;

  // Flow lookup
  localparam int unsigned LK_WAYS         = 4;
  localparam int unsigned LK_INDEX_W      = 10;
  localparam int unsigned LK_DEPTH        = 1024;
  localparam int unsigned LK_KEY_W        = 49;
  localparam int unsigned LK_STAGE_DEPTH  = 8;

  // Sequence numbers, timestamps and time
  localparam int unsigned SEQ_W           = 16;
  localparam int unsigned EXT_W           = 32;
  localparam int unsigned TS_W            = 32;
  localparam int unsigned SSRC_W          = 32;
  localparam int unsigned TIME_W          = 64;
  localparam int unsigned TICK_W          = 56;
  localparam int unsigned TICK_FRAC_W     = 40;
  localparam int unsigned DELAY_W         = 30;
  localparam int unsigned RATE_W          = 46;
  localparam int unsigned RATE_FRAC_W     = 32;
  localparam int unsigned TAU_W           = 32;

  // Counters
  localparam int unsigned CNT_W           = 48;
  localparam int unsigned LOST_W          = 16;

  // ===========================================================================
  // Shaper constants
  // ===========================================================================

  // Shortest scheduler entry to departure time in ns. The shaper never
  // extracts a packet earlier than LAMBDA_NS after its entry.
  localparam int unsigned LAMBDA_NS       = 20;
  localparam int unsigned EXTRACT_CYCLES  = 4;
  localparam int unsigned FLOW_LOOP_CYCLES = 6;

  // The port pacer restarts from ADT - PACER_SLACK_NS after an idle port, so
  // that extraction on the 2 or 3 ns steps of now loses no port time.
  localparam int unsigned PACER_SLACK_NS  = 4;

  // Places in a flow's regulator buffer, and credits the playout holds for
  // it. Two cover the credit round trip through the playout.
  localparam int unsigned REG_PLACES      = 2;

  // ===========================================================================
  // Flow commands
  // ===========================================================================

  typedef enum logic [1:0] {
    FLOW_CMD_NONE    = 2'd0,
    FLOW_CMD_ENABLE  = 2'd1,
    FLOW_CMD_DISABLE = 2'd2
  } flow_cmd_e;

  typedef struct packed {
    flow_cmd_e         cmd;
    logic [FLOW_W-1:0] flow;
  } flow_cmd_t;

  // ===========================================================================
  // Per-flow parameters
  // ===========================================================================

  typedef struct packed {
    // merge, slot manager, playout
    logic [SLOT_W-1:0]     ring_base;
    logic [RING_LOG_W-1:0] ring_log;
    logic [TICK_W-1:0]     tick;
    logic [DELAY_W-1:0]    delay;
    // shaper
    logic                  class_two;
    logic [RATE_W-1:0]     rate_x;
    logic [RATE_W-1:0]     rate_t;
    logic [TAU_W-1:0]      tau;
    logic [LEN_W-1:0]      nominal_len;
    // egress
    logic [47:0]           dst_mac;
    logic [47:0]           src_mac;
    logic                  vlan_en;
    logic [2:0]            vlan_pcp;
    logic [11:0]           vlan_vid;
    logic [31:0]           src_ip;
    logic [31:0]           dst_ip;
    logic [5:0]            dscp;
    logic [15:0]           src_port;
    logic [15:0]           dst_port;
    logic [SSRC_W-1:0]     ssrc;
  } flow_params_t;

  // ===========================================================================
  // Global configuration
  // ===========================================================================

  typedef struct packed {
    logic                  rx_enable;
    logic [AXI_ADDR_W-1:0] buf_base;
    logic [RATE_W-1:0]     port_rate;
    logic [7:0]            port_overhead;
    logic [15:0]           egress_latency;
    logic [3:0]            resync_k;
    logic [31:0]           stale_window;
    logic [31:0]           leg_holdoff;
    logic [31:0]           map_limit;
  } global_cfg_t;

  // ===========================================================================
  // Receive descriptor, parser to lookup
  // ===========================================================================

  typedef struct packed {
    logic                 leg;
    logic [31:0]          dst_ip;
    logic [15:0]          dst_port;
    logic [SEQ_W-1:0]     seq;
    logic [TS_W-1:0]      timestamp;
    logic [SSRC_W-1:0]    ssrc;
    logic [LEN_W-1:0]     length;
    logic [LEGBUF_AW-1:0] buf_ptr;
    logic [TIME_W-1:0]    arrival;
  } rx_desc_t;

  // ===========================================================================
  // Lookup result, lookup to merge
  // ===========================================================================

  typedef enum logic [1:0] {
    LK_PACKET  = 2'd0,
    LK_COMMAND = 2'd1
  } lk_kind_e;

  typedef struct packed {
    lk_kind_e          kind;
    logic              hit;
    logic [FLOW_W-1:0] flow;
    flow_cmd_e         cmd;
    rx_desc_t          desc;
  } lk_event_t;

  typedef struct packed {
    logic                  valid;
    logic [LK_KEY_W-1:0]   key;
    logic [FLOW_W-1:0]     flow;
  } lk_entry_t;

  typedef struct packed {
    logic [1:0]            way;
    logic [LK_INDEX_W-1:0] index;
    lk_entry_t             entry;
  } lk_stage_t;

  // ===========================================================================
  // Decision, slot manager to buffer writer
  // ===========================================================================

  typedef enum logic [1:0] {
    DEC_DROP    = 2'd0,
    DEC_ACCEPT  = 2'd1,
    DEC_COMMAND = 2'd2
  } dec_kind_e;

  typedef struct packed {
    dec_kind_e            kind;
    flow_cmd_e            cmd;
    logic                 leg;
    logic [LEGBUF_AW-1:0] buf_ptr;
    logic [LEN_W-1:0]     length;
    logic [FLOW_W-1:0]    flow;
    logic [EXT_W-1:0]     ext_seq;
    logic [SLOT_W-1:0]    slot;
    logic [TS_W-1:0]      timestamp;
    logic [TIME_W-1:0]    arrival;
    logic                 start;
    logic                 resync;
  } decision_t;

  // ===========================================================================
  // Completed write, buffer writer to playout
  // ===========================================================================

  typedef struct packed {
    logic              is_cmd;
    flow_cmd_e         cmd;
    logic [FLOW_W-1:0] flow;
    logic [EXT_W-1:0]  ext_seq;
    logic [SLOT_W-1:0] slot;
    logic [LEN_W-1:0]  length;
    logic [TS_W-1:0]   timestamp;
    logic [TIME_W-1:0] arrival;
    logic              start;
    logic              resync;
    logic              error;
  } written_t;

  // ===========================================================================
  // Release, playout to shaper
  // ===========================================================================

  typedef struct packed {
    logic              is_cmd;
    flow_cmd_e         cmd;
    logic [FLOW_W-1:0] flow;
    logic [EXT_W-1:0]  ext_seq;
    logic [SLOT_W-1:0] slot;
    logic [LEN_W-1:0]  length;
    logic [TIME_W-1:0] release_time;
  } release_t;

  // ===========================================================================
  // Departure, shaper to egress
  // ===========================================================================

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [EXT_W-1:0]  ext_seq;
    logic [SLOT_W-1:0] slot;
    logic [LEN_W-1:0]  length;
    logic [TIME_W-1:0] adt;
  } depart_t;

  // ===========================================================================
  // Slot release to the merge and slot manager
  // ===========================================================================

  // A word release clears the claimed bits of one 64-slot word under mask
  // and never moves the window base.
  typedef struct packed {
    logic [FLOW_W-1:0]         flow;
    logic [EXT_W-1:0]          ext_seq;
    logic [SLOT_W-1:0]         slot;
    logic                      word;
    logic [SLOT_WORD_BITS-1:0] mask;
    logic                      advance;
  } free_t;

  // ===========================================================================
  // Counter events
  // ===========================================================================

  typedef enum logic [3:0] {
    RXC_FRAME         = 4'd0,
    RXC_MAC_ERROR     = 4'd1,
    RXC_NOT_IPV4      = 4'd2,
    RXC_OPTIONS       = 4'd3,
    RXC_FRAGMENT      = 4'd4,
    RXC_NOT_UDP       = 4'd5,
    RXC_CHECKSUM      = 4'd6,
    RXC_LENGTH        = 4'd7,
    RXC_NOT_RTP       = 4'd8,
    RXC_BUF_OVERFLOW  = 4'd9,
    RXC_DESC_OVERFLOW = 4'd10,
    RXC_NOT_READY     = 4'd11,
    RXC_LOOKUP_MISS   = 4'd12,
    RXC_DISABLED      = 4'd13
  } rx_counter_e;

  localparam int unsigned NUM_LEG_COUNTERS = 14;

  typedef enum logic [3:0] {
    FLC_RECEIVED     = 4'd0,
    FLC_ACCEPTED     = 4'd1,
    FLC_DUPLICATE    = 4'd2,
    FLC_LATE         = 4'd3,
    FLC_TOO_FAR      = 4'd4,
    FLC_OVERRUN      = 4'd5,
    FLC_STALE        = 4'd6,
    FLC_LOST         = 4'd7,
    FLC_OUT_OF_ORDER = 4'd8
  } flow_leg_counter_e;

  localparam int unsigned NUM_FLOW_LEG_COUNTERS = 9;

  typedef enum logic [3:0] {
    FC_RESYNC      = 4'd0,
    FC_TS_JUMP     = 4'd1,
    FC_SKIPPED     = 4'd2,
    FC_DISCARDED   = 4'd3,
    FC_FLUSHED     = 4'd4,
    FC_TX_PACKETS  = 4'd5,
    FC_TX_BYTES    = 4'd6,
    FC_OVERDUE     = 4'd7,
    FC_LATE_LAUNCH = 4'd8
  } flow_counter_e;

  localparam int unsigned NUM_FLOW_COUNTERS = 9;

  typedef enum logic [3:0] {
    GC_WRITE_ERROR = 4'd0,
    GC_READ_ERROR  = 4'd1
  } global_counter_e;

  localparam int unsigned NUM_GLOBAL_COUNTERS = 2;

  typedef enum logic [1:0] {
    CNT_GROUP_LEG      = 2'd0,
    CNT_GROUP_FLOW_LEG = 2'd1,
    CNT_GROUP_FLOW     = 2'd2,
    CNT_GROUP_GLOBAL   = 2'd3
  } cnt_group_e;

  // One parser or lookup event per leg and cycle
  typedef struct packed {
    logic        leg;
    rx_counter_e counter;
  } leg_count_t;

  // One merge decision per cycle
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic              leg;
    logic              received;
    logic              accepted;
    logic              duplicate;
    logic              late;
    logic              too_far;
    logic              overrun;
    logic              stale;
    logic              out_of_order;
    logic [LOST_W-1:0] lost;
    logic              resync;
    logic              disabled;
  } merge_count_t;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic              ts_jump;
    logic [LOST_W-1:0] skipped;
    logic              discarded;
    logic [6:0]        flushed;
  } playout_count_t;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
  } shaper_count_t;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic              transmitted;
    logic [LEN_W:0]    bytes;
    logic              late_launch;
  } egress_count_t;

  typedef struct packed {
    cnt_group_e        group;
    logic [3:0]        index;
    logic              leg;
    logic [FLOW_W-1:0] flow;
    logic              clear;
  } cnt_request_t;

  // ===========================================================================
  // Interrupt status bits
  // ===========================================================================

  typedef enum int unsigned {
    IRQ_WRITE_ERROR  = 0,
    IRQ_READ_ERROR   = 1,
    IRQ_RX_OVERFLOW  = 2,
    IRQ_CFG_REFUSED  = 3,
    IRQ_COMMIT_DONE  = 4,
    IRQ_FLOW_DRAINED = 5,
    IRQ_LATE_LAUNCH  = 6,
    IRQ_OVERDUE      = 7
  } irq_bit_e;

  localparam int unsigned NUM_IRQ = 8;

  // ===========================================================================
  // Serial comparison
  // ===========================================================================

  function automatic logic seq_lt(input logic [EXT_W-1:0] a, input logic [EXT_W-1:0] b);
    logic [EXT_W-1:0] diff;
    diff = a - b;
    return diff[EXT_W-1];
  endfunction

endpackage
