// =============================================================================
// sps_regs_pkg.sv : register decode and flow parameter words
// =============================================================================

package sps_regs_pkg;

  import sps_pkg::*;
  import sps_reg_pkg::*;

  // ===========================================================================
  // Field positions
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned BUF_BASE_LSB     = SLOT_SHIFT;
  localparam int unsigned LK_PORT_LEG      = 16;
  localparam int unsigned LK_ENTRY_WAY     = 12;
  localparam int unsigned LK_ENTRY_VALID   = 16;
  localparam int unsigned LK_ENTRY_FLOW    = 20;
  localparam int unsigned CNT_SEL_LEG      = 8;
  localparam int unsigned CNT_SEL_FLOW     = 16;
  localparam int unsigned CNT_SEL_GROUP    = 28;
  localparam int unsigned PARAM_INDEX_W    = 5;
  localparam int unsigned PARAMS_W         = $bits(flow_params_t);
  // verilog_format: on

  typedef enum logic [5:0] {
    ADDR_NONE,
    ADDR_ID,
    ADDR_VERSION,
    ADDR_CTRL,
    ADDR_STATUS,
    ADDR_BUF_BASE_LO,
    ADDR_BUF_BASE_HI,
    ADDR_PORT_RATE_LO,
    ADDR_PORT_RATE_HI,
    ADDR_PORT_OVERHEAD,
    ADDR_EGRESS_LATENCY,
    ADDR_RESYNC_K,
    ADDR_STALE_WINDOW,
    ADDR_LEG_HOLDOFF,
    ADDR_MAP_LIMIT,
    ADDR_IRQ_STATUS,
    ADDR_IRQ_MASK,
    ADDR_FLOW_SEL,
    ADDR_FLOW_CMD,
    ADDR_FLOW_STATUS,
    ADDR_FLOW_PARAM,
    ADDR_LK_KEY_IP,
    ADDR_LK_KEY_PORT,
    ADDR_LK_ENTRY,
    ADDR_LK_CMD,
    ADDR_LK_STATUS,
    ADDR_LK_RD_KEY_IP,
    ADDR_LK_RD_KEY_PORT,
    ADDR_LK_RD_ENTRY,
    ADDR_LK_HASH01,
    ADDR_LK_HASH23,
    ADDR_CNT_SEL,
    ADDR_CNT_CMD,
    ADDR_CNT_STATUS,
    ADDR_CNT_DATA_LO,
    ADDR_CNT_DATA_HI,
    ADDR_COUNT
  } reg_addr_e;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic reg_addr_e decode(input logic [AXIL_ADDR_W-1:2] addr);
    logic [AXIL_ADDR_W-1:0] word;
    reg_addr_e              name;
    word = {addr, 2'b00};
    name = ADDR_NONE;
    unique case (word)
      REG_ID:             name = ADDR_ID;
      REG_VERSION:        name = ADDR_VERSION;
      REG_CTRL:           name = ADDR_CTRL;
      REG_STATUS:         name = ADDR_STATUS;
      REG_BUF_BASE_LO:    name = ADDR_BUF_BASE_LO;
      REG_BUF_BASE_HI:    name = ADDR_BUF_BASE_HI;
      REG_PORT_RATE_LO:   name = ADDR_PORT_RATE_LO;
      REG_PORT_RATE_HI:   name = ADDR_PORT_RATE_HI;
      REG_PORT_OVERHEAD:  name = ADDR_PORT_OVERHEAD;
      REG_EGRESS_LATENCY: name = ADDR_EGRESS_LATENCY;
      REG_RESYNC_K:       name = ADDR_RESYNC_K;
      REG_STALE_WINDOW:   name = ADDR_STALE_WINDOW;
      REG_LEG_HOLDOFF:    name = ADDR_LEG_HOLDOFF;
      REG_MAP_LIMIT:      name = ADDR_MAP_LIMIT;
      REG_IRQ_STATUS:     name = ADDR_IRQ_STATUS;
      REG_IRQ_MASK:       name = ADDR_IRQ_MASK;
      REG_FLOW_SEL:       name = ADDR_FLOW_SEL;
      REG_FLOW_CMD:       name = ADDR_FLOW_CMD;
      REG_FLOW_STATUS:    name = ADDR_FLOW_STATUS;
      REG_LK_KEY_IP:      name = ADDR_LK_KEY_IP;
      REG_LK_KEY_PORT:    name = ADDR_LK_KEY_PORT;
      REG_LK_ENTRY:       name = ADDR_LK_ENTRY;
      REG_LK_CMD:         name = ADDR_LK_CMD;
      REG_LK_STATUS:      name = ADDR_LK_STATUS;
      REG_LK_RD_KEY_IP:   name = ADDR_LK_RD_KEY_IP;
      REG_LK_RD_KEY_PORT: name = ADDR_LK_RD_KEY_PORT;
      REG_LK_RD_ENTRY:    name = ADDR_LK_RD_ENTRY;
      REG_LK_HASH01:      name = ADDR_LK_HASH01;
      REG_LK_HASH23:      name = ADDR_LK_HASH23;
      REG_CNT_SEL:        name = ADDR_CNT_SEL;
      REG_CNT_CMD:        name = ADDR_CNT_CMD;
      REG_CNT_STATUS:     name = ADDR_CNT_STATUS;
      REG_CNT_DATA_LO:    name = ADDR_CNT_DATA_LO;
      REG_CNT_DATA_HI:    name = ADDR_CNT_DATA_HI;
      default: begin
        if (word >= REG_FLOW_PARAM0
            && word < REG_FLOW_PARAM0 + AXIL_ADDR_W'(4 * NUM_FLOW_PARAM_REGS)) begin
          name = ADDR_FLOW_PARAM;
        end
      end
    endcase
    return name;
  endfunction

  function automatic logic [PARAM_INDEX_W-1:0] param_index(input logic [AXIL_ADDR_W-1:2] addr);
    return PARAM_INDEX_W'(addr - REG_FLOW_PARAM0[AXIL_ADDR_W-1:2]);
  endfunction

  // FLOW_PARAMi as software sees it
  function automatic logic [31:0] param_image(input flow_params_t p,
                                              input logic [PARAM_INDEX_W-1:0] index);
    logic [31:0] word;
    word = '0;
    unique case (index)
      5'd0:    word = {6'b0, p.vlan_en, p.class_two, 4'b0, p.ring_log, 2'b0, p.ring_base};
      5'd1:    word = p.tick[31:0];
      5'd2:    word = {8'b0, p.tick[55:32]};
      5'd3:    word = {2'b0, p.delay};
      5'd4:    word = p.rate_x[31:0];
      5'd5:    word = {18'b0, p.rate_x[45:32]};
      5'd6:    word = p.rate_t[31:0];
      5'd7:    word = {18'b0, p.rate_t[45:32]};
      5'd8:    word = p.tau;
      5'd9:    word = {p.vlan_vid, 1'b0, p.vlan_pcp, 4'b0, p.nominal_len};
      5'd10:   word = p.dst_mac[31:0];
      5'd11:   word = {p.src_mac[15:0], p.dst_mac[47:32]};
      5'd12:   word = p.src_mac[47:16];
      5'd13:   word = p.src_ip;
      5'd14:   word = p.dst_ip;
      5'd15:   word = {p.dst_port, p.src_port};
      5'd16:   word = p.ssrc;
      5'd17:   word = {26'b0, p.dscp};
      default: ;
    endcase
    return word;
  endfunction

  function automatic flow_params_t param_update(
    input flow_params_t p, input logic [PARAM_INDEX_W-1:0] index, input logic [31:0] value);
    flow_params_t q;
    q = p;
    unique case (index)
      5'd0: begin
        q.ring_base = value[13:0];
        q.ring_log  = value[19:16];
        q.class_two = value[24];
        q.vlan_en   = value[25];
      end
      5'd1:  q.tick[31:0]     = value;
      5'd2:  q.tick[55:32]    = value[23:0];
      5'd3:  q.delay          = value[29:0];
      5'd4:  q.rate_x[31:0]   = value;
      5'd5:  q.rate_x[45:32]  = value[13:0];
      5'd6:  q.rate_t[31:0]   = value;
      5'd7:  q.rate_t[45:32]  = value[13:0];
      5'd8:  q.tau            = value;
      5'd9: begin
        q.nominal_len = value[11:0];
        q.vlan_pcp    = value[18:16];
        q.vlan_vid    = value[31:20];
      end
      5'd10: q.dst_mac[31:0]  = value;
      5'd11: begin
        q.dst_mac[47:32] = value[15:0];
        q.src_mac[15:0]  = value[31:16];
      end
      5'd12: q.src_mac[47:16] = value;
      5'd13: q.src_ip         = value;
      5'd14: q.dst_ip         = value;
      5'd15: begin
        q.src_port = value[15:0];
        q.dst_port = value[31:16];
      end
      5'd16: q.ssrc           = value;
      5'd17: q.dscp           = value[5:0];
      default: ;
    endcase
    return q;
  endfunction

endpackage
