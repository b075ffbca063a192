// =============================================================================
// sps_ptp_pkg.sv : PTP core formats, records and inter-unit events
// =============================================================================

package sps_ptp_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MAX_PORTS      = 8;
  localparam int unsigned PORT_W         = 3;
  localparam int unsigned EXT_INPUTS     = 2;

  // Stream beats
  localparam int unsigned DATA_W         = 512;
  localparam int unsigned KEEP_W         = DATA_W / 8;
  localparam int unsigned BEAT_BYTES     = 64;

  // AXI4-Lite slave
  localparam int unsigned AXIL_ADDR_W    = 16;
  localparam int unsigned AXIL_DATA_W    = 32;

  // ===========================================================================
  // Time formats
  // ===========================================================================

  localparam int unsigned SEC_W          = 48;
  localparam int unsigned NS_W           = 30;
  localparam int unsigned FRAC_W         = 32;
  localparam int unsigned TS_FRAC_W      = 16;
  localparam int unsigned EPOCH_W        = 4;
  localparam logic [NS_W-1:0] NS_PER_SEC = NS_W'(1_000_000_000);

  // Increment and frequency word, ns per cycle
  localparam int unsigned INC_INT_W      = 8;
  localparam int unsigned INC_W          = INC_INT_W + FRAC_W;
  localparam int unsigned FREQ_W         = 32;
  localparam int unsigned FREQ_MAX_W     = 25;
  localparam logic [FREQ_MAX_W-1:0] FREQ_MAX_LIMIT = FREQ_MAX_W'(1 << 24);

  // 2.0833333 ns at 480 MHz
  localparam logic [INC_W-1:0] NOMINAL_INC_RESET = {8'd2, 32'h1555_5555};

  // System time, 48 integer ns and 32 fraction bits; its output drops 16
  localparam int unsigned SYS_INT_W      = 48;
  localparam int unsigned SYS_W          = SYS_INT_W + FRAC_W;
  localparam int unsigned SYS_OUT_W      = 64;

  // Correction field and servo values, signed ns with 16 fraction bits
  localparam int unsigned CF_W           = 64;

  // Latency corrections, signed 24.16 ns
  localparam int unsigned LAT_W          = 40;

  // ToD of a cycle, with the epoch of the steps and writes before it
  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } ptp_tod_t;

  typedef struct packed {
    ptp_tod_t             tod;
    logic [EPOCH_W-1:0]   epoch;
  } ptp_time_t;

  // Timestamp of an event message or an external event
  typedef struct packed {
    logic [SEC_W-1:0]     sec;
    logic [NS_W-1:0]      ns;
    logic [TS_FRAC_W-1:0] frac;
  } ptp_ts_t;

  // Step of the ToD: signed seconds, ns in [0, 10^9) and a fraction, so the
  // value is sec + (ns + frac / 2^32) / 10^9 seconds
  typedef struct packed {
    logic [SEC_W-1:0]   sec;
    logic [NS_W-1:0]    ns;
    logic [FRAC_W-1:0]  frac;
    logic [EPOCH_W-1:0] epoch;
  } ptp_step_t;

  typedef struct packed {
    logic [FREQ_W-1:0]  word;
    logic [EPOCH_W-1:0] epoch;
  } ptp_freq_t;

  // ===========================================================================
  // PTP messages
  // ===========================================================================

  localparam logic [15:0] ETHERTYPE_PTP  = 16'h88F7;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] UDP_PORT_EVENT = 16'd319;
  localparam logic [15:0] UDP_PORT_GENERAL = 16'd320;
  localparam logic [3:0]  PTP_VERSION    = 4'd2;

  typedef enum logic [3:0] {
    MSG_SYNC          = 4'h0,
    MSG_DELAY_REQ     = 4'h1,
    MSG_PDELAY_REQ    = 4'h2,
    MSG_PDELAY_RESP   = 4'h3,
    MSG_FOLLOW_UP     = 4'h8,
    MSG_DELAY_RESP    = 4'h9,
    MSG_PDELAY_RESP_FOLLOW_UP = 4'hA,
    MSG_ANNOUNCE      = 4'hB,
    MSG_SIGNALING     = 4'hC,
    MSG_MANAGEMENT    = 4'hD
  } ptp_msg_type_e;

  localparam int unsigned PORT_ID_W      = 80;

  // Fields of a parsed PTP message, with the local timestamp of its first
  // beat for event messages
  typedef struct packed {
    logic [3:0]           msg_type;
    logic [7:0]           domain;
    logic                 two_step;
    logic [CF_W-1:0]      correction;
    logic [PORT_ID_W-1:0] source_port;
    logic [15:0]          seq_id;
    logic [SEC_W-1:0]     body_sec;
    logic [31:0]          body_ns;
    logic [PORT_ID_W-1:0] requesting_port;
    ptp_ts_t              stamp;
    logic [EPOCH_W-1:0]   epoch;
  } ptp_msg_t;

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef enum logic [1:0] {
    SRC_RX  = 2'd0,
    SRC_TX  = 2'd1,
    SRC_EXT = 2'd2
  } ptp_source_e;

  typedef struct packed {
    ptp_source_e          source;
    logic [PORT_W-1:0]    index;
    logic [3:0]           msg_type;
    logic [7:0]           domain;
    logic [15:0]          seq_id;
    logic [PORT_ID_W-1:0] source_port;
    ptp_ts_t              stamp;
  } ptp_record_t;

  localparam int unsigned RECORD_W       = $bits(ptp_record_t);
  localparam int unsigned SOURCE_QUEUE_DEPTH = 4;
  localparam int unsigned RECORD_QUEUE_DEPTH = 256;
  localparam int unsigned RECORD_WORDS   = 8;

  // ===========================================================================
  // Port configuration
  // ===========================================================================

  typedef struct packed {
    logic                 rx_enable;
    logic                 tx_enable;
    logic                 ethernet;
    logic                 udp_ipv4;
    logic                 one_step;
    logic [LAT_W-1:0]     rx_correction;
    logic [LAT_W-1:0]     tx_correction;
  } ptp_port_cfg_t;

  // Ignored PTP frames of a receive tap, by reason
  typedef struct packed {
    logic mac_error;
    logic short_frame;
    logic bad_header;
    logic bad_version;
    logic transport_off;
  } ptp_rx_ignore_t;

  // ===========================================================================
  // Clock configuration and commands
  // ===========================================================================

  typedef enum logic [1:0] {
    CLOCK_CMD_SET      = 2'd0,
    CLOCK_CMD_STEP     = 2'd1,
    CLOCK_CMD_FREQ     = 2'd2,
    CLOCK_CMD_SNAPSHOT = 2'd3
  } ptp_clock_cmd_e;

  typedef struct packed {
    ptp_clock_cmd_e     cmd;
    ptp_tod_t           value;
    logic [FREQ_W-1:0]  freq;
  } ptp_clock_cmd_t;

  typedef struct packed {
    logic [INC_W-1:0]      nominal_inc;
    logic [FREQ_MAX_W-1:0] freq_max;
    logic [15:0]           pps_width;
    logic                  servo_enable;
  } ptp_clock_cfg_t;

  // Periodic output: start time, then a period of ns + num / den
  typedef struct packed {
    logic [SEC_W-1:0]  start_sec;
    logic [NS_W-1:0]   start_ns;
    logic [31:0]       period_ns;
    logic [15:0]       period_num;
    logic [15:0]       period_den;
    logic [15:0]       width;
  } ptp_perout_cfg_t;

  typedef struct packed {
    logic [EXT_INPUTS-1:0]            enable;
    logic [EXT_INPUTS-1:0][LAT_W-1:0] correction;
  } ptp_ext_cfg_t;

  // ===========================================================================
  // Matcher and servo
  // ===========================================================================

  typedef enum logic [2:0] {
    SERVO_DISABLED = 3'd0,
    SERVO_UNLOCKED = 3'd1,
    SERVO_LOCKING  = 3'd2,
    SERVO_LOCKED   = 3'd3,
    SERVO_HOLDOVER = 3'd4
  } ptp_servo_state_e;

  typedef struct packed {
    logic [PORT_W-1:0]    slave_port;
    logic [7:0]           domain;
    logic [PORT_ID_W-1:0] parent_port;
    logic [PORT_ID_W-1:0] own_port;
  } ptp_match_cfg_t;

  // Far samples carry the difference t2 - t1 as signed seconds and ns in
  // [0, 10^9) for a step; near ones its value in signed 48.16 ns.
  typedef enum logic {
    SAMPLE_SYNC  = 1'b0,
    SAMPLE_DELAY = 1'b1
  } ptp_sample_kind_e;

  typedef struct packed {
    ptp_sample_kind_e   kind;
    logic               far;
    logic [CF_W-1:0]    value;
    logic [SEC_W-1:0]   far_sec;
    logic [NS_W-1:0]    far_ns;
    logic [EPOCH_W-1:0] epoch;
  } ptp_sample_t;

  typedef struct packed {
    logic                 enable;
    logic                 step_in_lock;
    logic [15:0]          kp;
    logic [15:0]          ki;
    logic [5:0]           gain_shift;
    logic [2:0]           filter_shift;
    logic [31:0]          step_threshold;
    logic [31:0]          lock_threshold;
    logic [31:0]          unlock_threshold;
    logic [31:0]          outlier_threshold;
    logic [7:0]           lock_count;
    logic [31:0]          holdover_timeout;
    logic [31:0]          initial_delay;
    logic [FREQ_MAX_W-1:0] freq_max;
  } ptp_servo_cfg_t;

  // Matcher drops and events, one pulse each but the stale count, which is
  // 2 when a stale Sync and a stale Delay_Req arrive together
  typedef struct packed {
    logic       sync_replaced;
    logic       follow_up_unmatched;
    logic       delay_resp_unmatched;
    logic       delay_resp_no_sync;
    logic [1:0] stale_epoch;
    logic       sync_sample;
    logic       delay_sample;
    logic       bad_origin;
  } ptp_match_events_t;

  // Servo drops and events, one pulse each
  typedef struct packed {
    logic sample_taken;
    logic sample_replaced;
    logic sample_stale;
    logic delay_outlier;
    logic delay_negative;
    logic far_sample;
    logic step;
    logic state_change;
    logic unlock;
  } ptp_servo_events_t;

  // Clock drops and events, one pulse each
  typedef struct packed {
    logic servo_step_applied;
    logic servo_result_stale;
    logic servo_step_overridden;
    logic perout_fired;
    logic perout_disarmed;
  } ptp_clock_events_t;

endpackage
