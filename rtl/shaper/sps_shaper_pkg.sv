// =============================================================================
// sps_shaper_pkg.sv : shaper internal sizes, records and events
// =============================================================================

package sps_shaper_pkg;

  import sps_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Fixed-point times carry the rate's 32 fraction bits
  localparam int unsigned FRAC_W     = RATE_FRAC_W;
  localparam int unsigned FIXED_W    = TIME_W + FRAC_W;
  localparam int unsigned PROD_W     = LEN_W + RATE_W;
  localparam int unsigned PROD_INT_W = PROD_W - FRAC_W;
  localparam int unsigned PEAK_W     = PROD_INT_W + 1;
  localparam int unsigned SIGNED_W   = TIME_W + 2;

  // EDD key: due date, then the initial due date inverted. The due date is
  // compared serially, so queued due dates must lie within 2^47 ns of each
  // other. Equal due dates sort by a larger initial due date first, which is
  // the earlier entry. The initial due date is at most tau + LAMBDA_NS.
  localparam int unsigned DUE_W       = 48;
  localparam int unsigned IDD_W       = TAU_W + 1;
  localparam int unsigned EDD_KEY_W   = DUE_W + IDD_W;
  localparam int unsigned TIMER_KEY_W = 48;

  // Bypass registers beside the EDD queue. G of a packet in a register is
  // compared with now serially, like the due dates. The low bits of now give
  // its step from one cycle to the next.
  localparam int unsigned BYPASS_REGS = 2;
  localparam int unsigned HOLD_W      = 48;
  localparam int unsigned STEP_W      = 8;

  // A regulator timer closer than NEAR_NS waits in the near register. A timer
  // fires PREDICT_NS early, because its event reaches the eligibility test
  // five cycles later and time advances at least 2 ns per cycle.
  localparam int unsigned NEAR_NS    = 40;
  localparam int unsigned PREDICT_NS = 10;

  // ===========================================================================
  // Per-flow records
  // ===========================================================================

  typedef struct packed {
    logic             class_two;
    logic [TAU_W-1:0] delta;
    logic [IDD_W-1:0] tau_lambda;
  } sched_param_t;

  typedef struct packed {
    logic              vlan_en;
    logic [RATE_W-1:0] rate_x;
    logic [RATE_W-1:0] rate_t;
  } rate_param_t;

  // Packet in the regulator buffer. period is L x rate_t with 32 fraction
  // bits, peak is ceil(L x rate_x) - LAMBDA_NS, signed, and frame_len is L.
  // The port time is formed at extraction, with the port fields of that cycle.
  typedef struct packed {
    logic [EXT_W-1:0]  ext_seq;
    logic [SLOT_W-1:0] slot;
    logic [LEN_W-1:0]  length;
    logic [TIME_W-1:0] release_time;
    logic [PROD_W-1:0] period;
    logic [PEAK_W-1:0] peak;
    logic [LEN_W-1:0]  frame_len;
  } buffer_t;

  // Packet in the EDD queue
  typedef struct packed {
    logic [EXT_W-1:0]  ext_seq;
    logic [SLOT_W-1:0] slot;
    logic [LEN_W-1:0]  length;
    logic [PROD_W-1:0] period;
    logic [PEAK_W-1:0] peak;
    logic [LEN_W-1:0]  frame_len;
  } sched_t;

  typedef struct packed {
    logic [FIXED_W-1:0] tdt;
    logic [TIME_W-1:0]  earliest;
  } gcra_t;

  // Signed times, with room for a difference of two times
  typedef logic signed [SIGNED_W-1:0]        stime_t;
  typedef logic signed [SIGNED_W+FRAC_W-1:0] sfixed_t;

  // ===========================================================================
  // Flow events
  // ===========================================================================

  typedef enum logic [2:0] {
    EV_RELEASE = 3'd0,
    EV_ENABLE  = 3'd1,
    EV_DISABLE = 3'd2,
    EV_TIMER   = 3'd3,
    EV_DEPART  = 3'd4
  } event_e;

  typedef struct packed {
    event_e            kind;
    logic [FLOW_W-1:0] flow;
  } flow_event_t;

  // Entry into the scheduler. A packet in a bypass register is held until
  // now reaches g + LAMBDA_NS, unless first marks the first packet after
  // ENABLE. The two fields lead, so the fields below keep their places.
  typedef struct packed {
    logic                 first;
    logic [HOLD_W-1:0]    g;
    logic [FLOW_W-1:0]    flow;
    logic                 class_two;
    logic [EDD_KEY_W-1:0] key;
    sched_t               packet;
  } entry_t;

  // Place of a packet in the scheduler's order
  typedef struct packed {
    logic                 class_two;
    logic [EDD_KEY_W-1:0] key;
    logic [FLOW_W-1:0]    flow;
  } rank_t;

  // Outcome of a flow's test in the regulator pipeline. The keep and reset
  // fields hold both choices of max{ADT, TDT} of a departure; sel picks one.
  typedef struct packed {
    logic                  sel;
    logic                  ge_keep;
    logic                  ge_reset;
    logic                  ge_b;
    logic [REG_PLACES-1:0] ge_release;
    logic                  keep_over_b;
    logic                  reset_over_b;
    logic                  late_keep;
    logic                  late_reset;
    logic                  near_keep;
    logic                  near_reset;
    logic                  near_b;
    logic [REG_PLACES-1:0] near_release;
    logic [TIME_W-1:0]     g_next;
    logic [IDD_W-1:0]      idd_keep;
    logic [IDD_W-1:0]      idd_reset;
    logic [DUE_W-1:0]      due_keep;
    logic [DUE_W-1:0]      due_reset;
    logic [DUE_W-1:0]      due_delta;
    logic [TIME_W-1:0]     earliest;
  } reg_test_t;

  // Slot of a packet discarded from the regulator
  typedef struct packed {
    logic [EXT_W-1:0]  ext_seq;
    logic [SLOT_W-1:0] slot;
  } slot_ref_t;

endpackage
