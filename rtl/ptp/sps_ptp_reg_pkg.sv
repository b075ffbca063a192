// =============================================================================
// sps_ptp_reg_pkg.sv : PTP core register addresses and reset values
// =============================================================================

package sps_ptp_reg_pkg;

  // ===========================================================================
  // Identification and interrupt
  // ===========================================================================

  localparam logic [15:0] PREG_ID               = 16'h0000;
  localparam logic [15:0] PREG_VERSION          = 16'h0004;
  localparam logic [15:0] PREG_CONFIG           = 16'h0008;
  localparam logic [15:0] PREG_IRQ_STATUS       = 16'h0010;
  localparam logic [15:0] PREG_IRQ_MASK         = 16'h0014;

  // CONFIG holds the number of ports
  localparam int unsigned CONFIG_PORTS_LSB      = 0;

  // ===========================================================================
  // Clock
  // ===========================================================================

  localparam logic [15:0] PREG_CLOCK_CMD        = 16'h0020;
  localparam logic [15:0] PREG_CLOCK_SEC_HI     = 16'h0024;
  localparam logic [15:0] PREG_CLOCK_SEC_LO     = 16'h0028;
  localparam logic [15:0] PREG_CLOCK_NS         = 16'h002C;
  localparam logic [15:0] PREG_CLOCK_FRAC       = 16'h0030;
  localparam logic [15:0] PREG_NOMINAL_INC_HI   = 16'h0034;
  localparam logic [15:0] PREG_NOMINAL_INC_LO   = 16'h0038;
  localparam logic [15:0] PREG_FREQ             = 16'h003C;
  localparam logic [15:0] PREG_FREQ_MAX         = 16'h0040;
  localparam logic [15:0] PREG_EPOCH            = 16'h0044;
  localparam logic [15:0] PREG_SNAP_SEC_HI      = 16'h0048;
  localparam logic [15:0] PREG_SNAP_SEC_LO      = 16'h004C;
  localparam logic [15:0] PREG_SNAP_NS          = 16'h0050;
  localparam logic [15:0] PREG_SNAP_FRAC        = 16'h0054;
  localparam logic [15:0] PREG_SNAP_SYS_HI      = 16'h0058;
  localparam logic [15:0] PREG_SNAP_SYS_MID     = 16'h005C;
  localparam logic [15:0] PREG_SNAP_SYS_FRAC    = 16'h0060;
  localparam logic [15:0] PREG_PPS_WIDTH        = 16'h0070;

  // CLOCK_CMD takes a ptp_clock_cmd_e code in bits 1:0
  localparam int unsigned CLOCK_CMD_CODE_LSB    = 0;

  // ===========================================================================
  // Periodic output and external events
  // ===========================================================================

  localparam logic [15:0] PREG_PEROUT_CTRL      = 16'h0080;
  localparam logic [15:0] PREG_PEROUT_SEC_HI    = 16'h0084;
  localparam logic [15:0] PREG_PEROUT_SEC_LO    = 16'h0088;
  localparam logic [15:0] PREG_PEROUT_NS        = 16'h008C;
  localparam logic [15:0] PREG_PEROUT_PERIOD_NS = 16'h0090;
  localparam logic [15:0] PREG_PEROUT_PERIOD_FRAC = 16'h0094;
  localparam logic [15:0] PREG_PEROUT_WIDTH     = 16'h0098;
  localparam logic [15:0] PREG_EXT_CTRL         = 16'h00A0;
  localparam logic [15:0] PREG_EXT_CORR0_LO     = 16'h00A4;
  localparam logic [15:0] PREG_EXT_CORR0_HI     = 16'h00A8;
  localparam logic [15:0] PREG_EXT_CORR1_LO     = 16'h00AC;
  localparam logic [15:0] PREG_EXT_CORR1_HI     = 16'h00B0;

  // PEROUT_CTRL: ARM and DISARM written, ARMED read
  localparam int unsigned PEROUT_CTRL_ARM       = 0;
  localparam int unsigned PEROUT_CTRL_DISARM    = 1;
  localparam int unsigned PEROUT_CTRL_ARMED     = 0;
  localparam int unsigned PEROUT_FRAC_NUM_LSB   = 0;
  localparam int unsigned PEROUT_FRAC_DEN_LSB   = 16;
  localparam int unsigned EXT_CTRL_ENABLE_LSB   = 0;

  // ===========================================================================
  // Ports, 0x20 apart
  // ===========================================================================

  localparam logic [15:0] PREG_PORT_BASE        = 16'h0100;
  localparam logic [15:0] PREG_PORT_STRIDE      = 16'h0020;
  localparam logic [15:0] PREG_PORT_CTRL        = 16'h0000;
  localparam logic [15:0] PREG_PORT_RX_CORR_LO  = 16'h0004;
  localparam logic [15:0] PREG_PORT_RX_CORR_HI  = 16'h0008;
  localparam logic [15:0] PREG_PORT_TX_CORR_LO  = 16'h000C;
  localparam logic [15:0] PREG_PORT_TX_CORR_HI  = 16'h0010;

  // PORT_CTRL fields
  localparam int unsigned PORT_CTRL_RX_ENABLE   = 0;
  localparam int unsigned PORT_CTRL_TX_ENABLE   = 1;
  localparam int unsigned PORT_CTRL_ETHERNET    = 2;
  localparam int unsigned PORT_CTRL_UDP_IPV4    = 3;
  localparam int unsigned PORT_CTRL_ONE_STEP    = 4;

  // ===========================================================================
  // Matcher and servo
  // ===========================================================================

  localparam logic [15:0] PREG_SERVO_CTRL       = 16'h0200;
  localparam logic [15:0] PREG_SLAVE_PORT       = 16'h0204;
  localparam logic [15:0] PREG_DOMAIN           = 16'h0208;
  localparam logic [15:0] PREG_PARENT_ID_HI     = 16'h020C;
  localparam logic [15:0] PREG_PARENT_ID_LO     = 16'h0210;
  localparam logic [15:0] PREG_PARENT_PORT      = 16'h0214;
  localparam logic [15:0] PREG_OWN_ID_HI        = 16'h0218;
  localparam logic [15:0] PREG_OWN_ID_LO        = 16'h021C;
  localparam logic [15:0] PREG_OWN_PORT         = 16'h0220;
  localparam logic [15:0] PREG_SERVO_KP         = 16'h0224;
  localparam logic [15:0] PREG_SERVO_KI         = 16'h0228;
  localparam logic [15:0] PREG_SERVO_SHIFT      = 16'h022C;
  localparam logic [15:0] PREG_STEP_THRESHOLD   = 16'h0230;
  localparam logic [15:0] PREG_LOCK_THRESHOLD   = 16'h0234;
  localparam logic [15:0] PREG_UNLOCK_THRESHOLD = 16'h0238;
  localparam logic [15:0] PREG_OUTLIER_THRESHOLD = 16'h023C;
  localparam logic [15:0] PREG_LOCK_COUNT       = 16'h0240;
  localparam logic [15:0] PREG_HOLDOVER_TIMEOUT = 16'h0244;
  localparam logic [15:0] PREG_INITIAL_DELAY    = 16'h0248;
  localparam logic [15:0] PREG_SERVO_STATUS     = 16'h0260;
  localparam logic [15:0] PREG_SERVO_OFFSET_HI  = 16'h0264;
  localparam logic [15:0] PREG_SERVO_OFFSET_LO  = 16'h0268;
  localparam logic [15:0] PREG_SERVO_DELAY_HI   = 16'h026C;
  localparam logic [15:0] PREG_SERVO_DELAY_LO   = 16'h0270;
  localparam logic [15:0] PREG_SERVO_FREQ       = 16'h0274;
  localparam logic [15:0] PREG_SERVO_INTEGRAL   = 16'h0278;

  // SERVO_CTRL fields
  localparam int unsigned SERVO_CTRL_ENABLE       = 0;
  localparam int unsigned SERVO_CTRL_STEP_IN_LOCK = 1;

  // SERVO_SHIFT and SERVO_STATUS fields
  localparam int unsigned SERVO_SHIFT_GAIN_LSB  = 0;
  localparam int unsigned SERVO_SHIFT_FILTER_LSB = 8;
  localparam int unsigned SERVO_STATUS_STATE_LSB = 0;
  localparam int unsigned SERVO_STATUS_LOADED   = 3;

  // ===========================================================================
  // Record readout
  // ===========================================================================

  localparam logic [15:0] PREG_RECORD_WORD0     = 16'h0300;
  localparam logic [15:0] PREG_RECORD_STATUS    = 16'h0320;

  // Record word 0 and 1 fields, and RECORD_STATUS
  localparam int unsigned RECORD_VALID          = 31;
  localparam int unsigned RECORD_SOURCE_LSB     = 20;
  localparam int unsigned RECORD_INDEX_LSB      = 16;
  localparam int unsigned RECORD_DOMAIN_LSB     = 8;
  localparam int unsigned RECORD_MSG_TYPE_LSB   = 0;
  localparam int unsigned RECORD_PORT_NUMBER_LSB = 16;
  localparam int unsigned RECORD_SEQ_ID_LSB     = 0;
  localparam int unsigned RECORD_STATUS_COUNT_LSB = 0;

  // ===========================================================================
  // Counters, 32-bit saturating, cleared by a write
  // ===========================================================================

  localparam logic [15:0] PREG_COUNTER_BASE     = 16'h0400;

  // Per port, at COUNTER_BASE + 0x40 x port + 4 x index
  localparam logic [15:0] PORT_COUNTER_STRIDE   = 16'h0040;

  typedef enum logic [3:0] {
    PCNT_RX_EVENT         = 4'd0,
    PCNT_RX_GENERAL       = 4'd1,
    PCNT_RX_IGN_MAC_ERROR = 4'd2,
    PCNT_RX_IGN_SHORT     = 4'd3,
    PCNT_RX_IGN_HEADER    = 4'd4,
    PCNT_RX_IGN_VERSION   = 4'd5,
    PCNT_RX_IGN_TRANSPORT = 4'd6,
    PCNT_TX_EVENT         = 4'd7,
    PCNT_TX_ONE_STEP      = 4'd8,
    PCNT_TX_ONE_STEP_ETH  = 4'd9,
    PCNT_TX_RESET_DROP    = 4'd10,
    PCNT_RX_RECORD_DROP   = 4'd11,
    PCNT_TX_RECORD_DROP   = 4'd12
  } ptp_port_counter_e;

  localparam int unsigned PORT_COUNTERS         = 13;

  // Core counters, at COUNTER_BASE + 0x200 + 4 x index
  localparam logic [15:0] PREG_CORE_COUNTER_BASE = 16'h0600;

  typedef enum logic [4:0] {
    CCNT_EXT0_RECORD_DROP     = 5'd0,
    CCNT_EXT1_RECORD_DROP     = 5'd1,
    CCNT_SYNC_REPLACED        = 5'd2,
    CCNT_FOLLOW_UP_UNMATCHED  = 5'd3,
    CCNT_DELAY_RESP_UNMATCHED = 5'd4,
    CCNT_DELAY_RESP_NO_SYNC   = 5'd5,
    CCNT_STALE_EPOCH          = 5'd6,
    CCNT_SYNC_SAMPLES         = 5'd7,
    CCNT_DELAY_SAMPLES        = 5'd8,
    CCNT_SERVO_SAMPLES        = 5'd9,
    CCNT_SAMPLE_REPLACED      = 5'd10,
    CCNT_DELAY_OUTLIER        = 5'd11,
    CCNT_DELAY_NEGATIVE       = 5'd12,
    CCNT_FAR_SAMPLES          = 5'd13,
    CCNT_SERVO_STEPS          = 5'd14,
    CCNT_RESULT_STALE         = 5'd15,
    CCNT_STEP_OVERRIDDEN      = 5'd16,
    CCNT_SW_STEPS             = 5'd17,
    CCNT_SAMPLE_STALE         = 5'd18,
    CCNT_BAD_ORIGIN           = 5'd19
  } ptp_core_counter_e;

  localparam int unsigned CORE_COUNTERS         = 20;

  // ===========================================================================
  // Interrupt status bits
  // ===========================================================================

  localparam int unsigned IRQ_SERVO_STATE       = 0;
  localparam int unsigned IRQ_SERVO_STEP        = 1;
  localparam int unsigned IRQ_SERVO_UNLOCK      = 2;
  localparam int unsigned IRQ_RECORD_DROP       = 3;
  localparam int unsigned IRQ_RECORD_READY      = 4;
  localparam int unsigned IRQ_PEROUT_FIRED      = 5;
  localparam int unsigned IRQ_PEROUT_DISARMED   = 6;
  localparam int unsigned IRQ_EXT_EVENT         = 7;
  localparam int unsigned IRQ_BITS              = 8;

  // ===========================================================================
  // Values and reset values
  // ===========================================================================

  localparam logic [31:0] PTP_ID_VALUE          = 32'h5054_5031;
  localparam logic [31:0] PTP_VERSION_VALUE     = 32'h0001_0000;
  localparam logic [31:0] PPS_WIDTH_RESET       = 32'd48_000;
  localparam logic [31:0] FREQ_MAX_RESET        = 32'h0100_0000;
  localparam logic [31:0] SERVO_KP_RESET        = 32'd25_655;
  localparam logic [31:0] SERVO_KI_RESET        = 32'd10_995;
  localparam logic [31:0] SERVO_SHIFT_RESET     = {21'd0, 3'd2, 2'd0, 6'd24};
  localparam logic [31:0] STEP_THRESHOLD_RESET  = 32'd20_000;
  localparam logic [31:0] LOCK_THRESHOLD_RESET  = 32'd100;
  localparam logic [31:0] UNLOCK_THRESHOLD_RESET = 32'd1_000;
  localparam logic [31:0] OUTLIER_THRESHOLD_RESET = 32'd1_000;
  localparam logic [31:0] LOCK_COUNT_RESET      = 32'd16;
  localparam logic [31:0] HOLDOVER_TIMEOUT_RESET = 32'd1_953_125;

endpackage
