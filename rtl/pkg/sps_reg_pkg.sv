// =============================================================================
// sps_reg_pkg.sv : register addresses, fields and reset values
// =============================================================================

package sps_reg_pkg;

  // ===========================================================================
  // Global registers
  // ===========================================================================

  localparam logic [15:0] REG_ID             = 16'h0000;
  localparam logic [15:0] REG_VERSION        = 16'h0004;
  localparam logic [15:0] REG_CTRL           = 16'h0008;
  localparam logic [15:0] REG_STATUS         = 16'h000C;
  localparam logic [15:0] REG_BUF_BASE_LO    = 16'h0010;
  localparam logic [15:0] REG_BUF_BASE_HI    = 16'h0014;
  localparam logic [15:0] REG_PORT_RATE_LO   = 16'h0018;
  localparam logic [15:0] REG_PORT_RATE_HI   = 16'h001C;
  localparam logic [15:0] REG_PORT_OVERHEAD  = 16'h0020;
  localparam logic [15:0] REG_EGRESS_LATENCY = 16'h0024;
  localparam logic [15:0] REG_RESYNC_K       = 16'h0028;
  localparam logic [15:0] REG_STALE_WINDOW   = 16'h002C;
  localparam logic [15:0] REG_LEG_HOLDOFF    = 16'h0030;
  localparam logic [15:0] REG_MAP_LIMIT      = 16'h0034;
  localparam logic [15:0] REG_IRQ_STATUS     = 16'h0040;
  localparam logic [15:0] REG_IRQ_MASK       = 16'h0044;

  // ===========================================================================
  // Per-flow indirect access
  // ===========================================================================

  localparam logic [15:0] REG_FLOW_SEL       = 16'h0100;
  localparam logic [15:0] REG_FLOW_CMD       = 16'h0104;
  localparam logic [15:0] REG_FLOW_STATUS    = 16'h0108;
  localparam logic [15:0] REG_FLOW_PARAM0    = 16'h0140;
  localparam int unsigned NUM_FLOW_PARAM_REGS = 18;

  // ===========================================================================
  // Lookup staging and readback
  // ===========================================================================

  localparam logic [15:0] REG_LK_KEY_IP      = 16'h0200;
  localparam logic [15:0] REG_LK_KEY_PORT    = 16'h0204;
  localparam logic [15:0] REG_LK_ENTRY       = 16'h0208;
  localparam logic [15:0] REG_LK_CMD         = 16'h020C;
  localparam logic [15:0] REG_LK_STATUS      = 16'h0210;
  localparam logic [15:0] REG_LK_RD_KEY_IP   = 16'h0214;
  localparam logic [15:0] REG_LK_RD_KEY_PORT = 16'h0218;
  localparam logic [15:0] REG_LK_RD_ENTRY    = 16'h021C;
  localparam logic [15:0] REG_LK_HASH01      = 16'h0220;
  localparam logic [15:0] REG_LK_HASH23      = 16'h0224;

  // ===========================================================================
  // Counter indirect read
  // ===========================================================================

  localparam logic [15:0] REG_CNT_SEL        = 16'h0300;
  localparam logic [15:0] REG_CNT_CMD        = 16'h0304;
  localparam logic [15:0] REG_CNT_STATUS     = 16'h0308;
  localparam logic [15:0] REG_CNT_DATA_LO    = 16'h030C;
  localparam logic [15:0] REG_CNT_DATA_HI    = 16'h0310;

  // ===========================================================================
  // Values and reset values
  // ===========================================================================

  localparam logic [31:0] ID_VALUE           = 32'h5350_5331;
  localparam logic [31:0] VERSION_VALUE      = 32'h0001_0000;
  localparam logic [31:0] PORT_RATE_LO_RESET = 32'h147A_E148;
  localparam logic [31:0] PORT_OVERHEAD_RESET = 32'd24;
  localparam logic [31:0] RESYNC_K_RESET     = 32'd2;
  localparam logic [31:0] STALE_WINDOW_RESET = 32'd10_000_000;
  localparam logic [31:0] LEG_HOLDOFF_RESET  = 32'd1_000_000;
  localparam logic [31:0] MAP_LIMIT_RESET    = 32'd100_000_000;

  // CTRL
  localparam int unsigned CTRL_RX_ENABLE     = 0;

  // STATUS
  localparam int unsigned STATUS_INIT_DONE   = 0;

  // FLOW_CMD codes
  localparam logic [2:0] FLOW_OP_WRITE       = 3'd1;
  localparam logic [2:0] FLOW_OP_READ        = 3'd2;
  localparam logic [2:0] FLOW_OP_ENABLE      = 3'd3;
  localparam logic [2:0] FLOW_OP_DISABLE     = 3'd4;

  // FLOW_STATUS
  localparam int unsigned FLOW_ST_ENABLED    = 0;
  localparam int unsigned FLOW_ST_BUSY       = 1;
  localparam int unsigned FLOW_ST_PENDING    = 2;
  localparam int unsigned FLOW_ST_REFUSED    = 3;

  // LK_CMD codes
  localparam logic [2:0] LK_OP_STAGE         = 3'd1;
  localparam logic [2:0] LK_OP_COMMIT        = 3'd2;
  localparam logic [2:0] LK_OP_READ          = 3'd3;
  localparam logic [2:0] LK_OP_CLEAR         = 3'd4;

  // LK_STATUS
  localparam int unsigned LK_ST_COUNT_LSB    = 0;
  localparam int unsigned LK_ST_BUSY         = 8;
  localparam int unsigned LK_ST_FULL         = 9;

  // CNT_CMD codes
  localparam logic [1:0] CNT_OP_READ         = 2'd1;
  localparam logic [1:0] CNT_OP_READ_CLEAR   = 2'd2;

endpackage
