// =============================================================================
// sps_regs.sv : control registers, flow commands and interrupt
// =============================================================================

module sps_regs
  import sps_pkg::*;
  import sps_reg_pkg::*;
  import sps_regs_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // AXI4-Lite
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [2:0]             s_axil_awprot_i,
  input  logic                   s_axil_awvalid_i,
  output logic                   s_axil_awready_o,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
  input  logic [3:0]             s_axil_wstrb_i,
  input  logic                   s_axil_wvalid_i,
  output logic                   s_axil_wready_o,
  output logic [1:0]             s_axil_bresp_o,
  output logic                   s_axil_bvalid_o,
  input  logic                   s_axil_bready_i,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [2:0]             s_axil_arprot_i,
  input  logic                   s_axil_arvalid_i,
  output logic                   s_axil_arready_o,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
  output logic [1:0]             s_axil_rresp_o,
  output logic                   s_axil_rvalid_o,
  input  logic                   s_axil_rready_i,

  // Configuration
  output global_cfg_t            cfg_o,
  input  logic                   init_done_i,
  output logic                   param_valid_o,
  output logic [FLOW_W-1:0]      param_flow_o,
  output flow_params_t           param_o,

  // Flow commands and busy sources
  output logic                   cmd_valid_o,
  output flow_cmd_t              cmd_o,
  input  logic                   cmd_ready_i,
  input  logic                   disable_done_valid_i,
  input  logic [FLOW_W-1:0]      disable_done_flow_i,
  input  logic [NUM_FLOWS-1:0]   claimed_i,
  input  logic [NUM_FLOWS-1:0]   holding_i,

  // Lookup staging and readback
  output logic                   stage_valid_o,
  output lk_stage_t              stage_o,
  output logic                   stage_clear_o,
  input  logic [3:0]             stage_count_i,
  output logic                   commit_o,
  input  logic                   commit_busy_i,
  input  logic                   commit_done_i,
  output logic                   lk_read_valid_o,
  output logic [1:0]             lk_read_way_o,
  output logic [LK_INDEX_W-1:0]  lk_read_index_o,
  input  logic                   lk_read_done_i,
  input  lk_entry_t              lk_read_entry_i,

  // Counter read
  output logic                   cnt_req_valid_o,
  output cnt_request_t           cnt_req_o,
  input  logic                   cnt_req_ready_i,
  input  logic                   cnt_rsp_valid_i,
  input  logic [CNT_W-1:0]       cnt_rsp_data_i,

  // Interrupt
  input  logic [NUM_IRQ-1:0]     irq_event_i,
  output logic                   irq_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Bus front end
  // ===========================================================================

  logic                   reg_wr;
  logic [AXIL_ADDR_W-1:2] reg_wr_addr;
  logic [AXIL_DATA_W-1:0] reg_wr_data;
  logic [3:0]             reg_wr_strb;
  logic                   reg_wr_error;
  logic [AXIL_ADDR_W-1:2] reg_rd_addr;
  logic [AXIL_DATA_W-1:0] reg_rd_data;
  logic                   reg_rd_error;

  sps_axil_slave #(
    .ADDR_W (AXIL_ADDR_W),
    .DATA_W (AXIL_DATA_W)
  ) u_axil_slave (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_axil_awaddr_i  (s_axil_awaddr_i),
    .s_axil_awprot_i  (s_axil_awprot_i),
    .s_axil_awvalid_i (s_axil_awvalid_i),
    .s_axil_awready_o (s_axil_awready_o),
    .s_axil_wdata_i   (s_axil_wdata_i),
    .s_axil_wstrb_i   (s_axil_wstrb_i),
    .s_axil_wvalid_i  (s_axil_wvalid_i),
    .s_axil_wready_o  (s_axil_wready_o),
    .s_axil_bresp_o   (s_axil_bresp_o),
    .s_axil_bvalid_o  (s_axil_bvalid_o),
    .s_axil_bready_i  (s_axil_bready_i),
    .s_axil_araddr_i  (s_axil_araddr_i),
    .s_axil_arprot_i  (s_axil_arprot_i),
    .s_axil_arvalid_i (s_axil_arvalid_i),
    .s_axil_arready_o (s_axil_arready_o),
    .s_axil_rdata_o   (s_axil_rdata_o),
    .s_axil_rresp_o   (s_axil_rresp_o),
    .s_axil_rvalid_o  (s_axil_rvalid_o),
    .s_axil_rready_i  (s_axil_rready_i),
    .reg_wr_o         (reg_wr),
    .reg_wr_addr_o    (reg_wr_addr),
    .reg_wr_data_o    (reg_wr_data),
    .reg_wr_strb_o    (reg_wr_strb),
    .reg_wr_error_i   (reg_wr_error),
    // Reads have no side effects here
    /* verilator lint_off PINCONNECTEMPTY */
    .reg_rd_o         (),
    /* verilator lint_on PINCONNECTEMPTY */
    .reg_rd_addr_o    (reg_rd_addr),
    .reg_rd_data_i    (reg_rd_data),
    .reg_rd_error_i   (reg_rd_error)
  );

  reg_addr_e              wr_name;
  reg_addr_e              rd_name;
  logic [AXIL_DATA_W-1:0] wr_mask;
  logic [AXIL_DATA_W-1:0] wr_value;

  assign wr_name      = decode(reg_wr_addr);
  assign rd_name      = decode(reg_rd_addr);
  assign reg_wr_error = (wr_name == ADDR_NONE);
  assign reg_rd_error = (rd_name == ADDR_NONE);

  for (genvar b = 0; b < 4; b++) begin : g_wr_mask
    assign wr_mask[8*b+:8] = {8{reg_wr_strb[b]}};
  end

  // ===========================================================================
  // Register state
  // ===========================================================================

  // Global
  logic                                rx_enable_q;
  logic [AXI_ADDR_W-1:BUF_BASE_LSB]    buf_base_q;
  logic [RATE_W-1:0]                   port_rate_q;
  logic [7:0]                          port_overhead_q;
  logic [15:0]                         egress_latency_q;
  logic [3:0]                          resync_k_q;
  logic [31:0]                         stale_window_q;
  logic [31:0]                         leg_holdoff_q;
  logic [31:0]                         map_limit_q;
  logic [NUM_IRQ-1:0]                  irq_status_q;
  logic [NUM_IRQ-1:0]                  irq_mask_q;
  logic                                init_done_q;

  // Flows
  logic [FLOW_W-1:0]                   flow_sel_q;
  flow_params_t                        staging_q;
  logic                                refused_q;
  logic                                sel_enabled_q;
  logic                                sel_busy_q;

  // Lookup
  logic [31:0]                         lk_key_ip_q;
  logic [15:0]                         lk_key_port_q;
  logic                                lk_key_leg_q;
  logic [LK_INDEX_W-1:0]               lk_index_q;
  logic [1:0]                          lk_way_q;
  logic                                lk_valid_q;
  logic [FLOW_W-1:0]                   lk_flow_q;
  lk_entry_t                           lk_rd_entry_q;
  logic [LK_WAYS-1:0][LK_INDEX_W-1:0]  lk_hash_q;
  logic                                commit_pending_q;
  logic                                lk_read_pending_q;

  // Counters
  logic [3:0]                          cnt_index_q;
  logic                                cnt_leg_q;
  logic [FLOW_W-1:0]                   cnt_flow_q;
  cnt_group_e                          cnt_group_q;
  logic                                cnt_busy_q;
  logic [CNT_W-1:0]                    cnt_data_q;

  logic [LK_KEY_W-1:0]                 lk_key;

  assign lk_key = {lk_key_leg_q, lk_key_ip_q, lk_key_port_q};

  // ===========================================================================
  // Flow commands
  // ===========================================================================

  logic                 flow_cmd_wr;
  logic                 flow_ok;
  logic                 flow_accept;
  logic                 flow_refuse;
  logic                 flow_pending;
  logic                 do_write;
  logic                 do_read;
  logic                 do_enable;
  logic                 do_disable;
  logic [2:0]           flow_op;
  logic                 cmd_valid_q;
  flow_cmd_t            cmd_q;
  logic                 param_valid_q;
  logic [FLOW_W-1:0]    param_flow_q;
  logic                 shadow_read_q;
  logic [NUM_FLOWS-1:0] enabled_q;
  logic [NUM_FLOWS-1:0] enabled_d;
  logic [NUM_FLOWS-1:0] disabling_q;
  logic [NUM_FLOWS-1:0] disabling_d;
  logic [NUM_FLOWS-1:0] busy;
  logic [NUM_FLOWS-1:0] busy_q;
  logic                 drained_q;
  logic [3:0]           flow_status;

  assign flow_op      = reg_wr_data[2:0];
  assign flow_cmd_wr  = reg_wr && wr_name == ADDR_FLOW_CMD && reg_wr_strb[0];
  assign flow_pending = cmd_valid_q || shadow_read_q;

  always_comb begin
    flow_status                  = '0;
    flow_status[FLOW_ST_ENABLED] = sel_enabled_q;
    flow_status[FLOW_ST_BUSY]    = sel_busy_q;
    flow_status[FLOW_ST_PENDING] = flow_pending;
    flow_status[FLOW_ST_REFUSED] = refused_q;
  end

  // The enabled and busy views of the selected flow are one cycle old. The
  // bus front end executes writes at least three cycles apart, so a command
  // always sees the effect of the write before it.
  always_comb begin
    unique case (flow_op)
      FLOW_OP_WRITE:   flow_ok = !sel_enabled_q && !sel_busy_q;
      FLOW_OP_READ:    flow_ok = 1'b1;
      FLOW_OP_ENABLE:  flow_ok = !sel_enabled_q && !sel_busy_q;
      FLOW_OP_DISABLE: flow_ok = sel_enabled_q;
      default:         flow_ok = 1'b0;
    endcase
  end

  assign flow_accept = flow_cmd_wr && flow_ok && init_done_q && !flow_pending;
  assign flow_refuse = flow_cmd_wr && !flow_accept;
  assign do_write    = flow_accept && flow_op == FLOW_OP_WRITE;
  assign do_read     = flow_accept && flow_op == FLOW_OP_READ;
  assign do_enable   = flow_accept && flow_op == FLOW_OP_ENABLE;
  assign do_disable  = flow_accept && flow_op == FLOW_OP_DISABLE;

  // Busy from DISABLE until the shaper is done, and while slots or a
  // shaper packet of the flow remain
  assign busy = disabling_q | claimed_i | holding_i;

  always_comb begin
    enabled_d   = enabled_q;
    disabling_d = disabling_q;
    if (disable_done_valid_i) begin
      disabling_d[disable_done_flow_i] = 1'b0;
    end
    if (do_enable) begin
      enabled_d[flow_sel_q] = 1'b1;
    end
    if (do_disable) begin
      enabled_d[flow_sel_q]   = 1'b0;
      disabling_d[flow_sel_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q     <= '0;
      disabling_q   <= '0;
      busy_q        <= '0;
      drained_q     <= 1'b0;
      sel_enabled_q <= 1'b0;
      sel_busy_q    <= 1'b0;
      cmd_valid_q   <= 1'b0;
      cmd_q         <= '{cmd: FLOW_CMD_NONE, flow: '0};
      param_valid_q <= 1'b0;
      param_flow_q  <= '0;
      shadow_read_q <= 1'b0;
    end else begin
      enabled_q     <= enabled_d;
      disabling_q   <= disabling_d;
      busy_q        <= busy;
      drained_q     <= |(busy_q & ~busy & ~enabled_q);
      sel_enabled_q <= enabled_q[flow_sel_q];
      sel_busy_q    <= busy[flow_sel_q];

      if (cmd_valid_q && cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (do_enable || do_disable) begin
        cmd_valid_q <= 1'b1;
        cmd_q.cmd   <= do_enable ? FLOW_CMD_ENABLE : FLOW_CMD_DISABLE;
        cmd_q.flow  <= flow_sel_q;
      end

      param_valid_q <= do_write;
      if (do_write) begin
        param_flow_q <= flow_sel_q;
      end
      shadow_read_q <= do_read;
    end
  end

  assign cmd_valid_o   = cmd_valid_q;
  assign cmd_o         = cmd_q;
  assign param_valid_o = param_valid_q;
  assign param_flow_o  = param_flow_q;

  // The staging registers cannot change in the cycle after a WRITE, so they
  // drive the broadcast directly.
  assign param_o       = staging_q;

  // ===========================================================================
  // Parameter shadow
  // ===========================================================================

  logic                 shadow_en;
  logic                 shadow_wr;
  logic [FLOW_W-1:0]    shadow_addr;
  logic [PARAMS_W-1:0]  shadow_wr_data;
  logic [PARAMS_W-1:0]  shadow_rd_data;
  logic [FLOW_W-1:0]    clear_row_q;
  logic                 clear_done_q;

  // Cleared after reset, so a READ of a flow never written returns zeros
  assign shadow_en      = !clear_done_q || do_write || do_read;
  assign shadow_wr      = !clear_done_q || do_write;
  assign shadow_addr    = clear_done_q ? flow_sel_q : clear_row_q;
  assign shadow_wr_data = clear_done_q ? PARAMS_W'(staging_q) : '0;

  sps_ram_1rw #(
    .DEPTH (NUM_FLOWS),
    .WIDTH (PARAMS_W)
  ) u_shadow (
    .clk_i     (clk_i),
    .en_i      (shadow_en),
    .wr_i      (shadow_wr),
    .addr_i    (shadow_addr),
    .wr_data_i (shadow_wr_data),
    .rd_data_o (shadow_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_row_q  <= '0;
      clear_done_q <= 1'b0;
      init_done_q  <= 1'b0;
    end else begin
      if (!clear_done_q) begin
        clear_row_q  <= clear_row_q + 1'b1;
        clear_done_q <= (clear_row_q == FLOW_W'(NUM_FLOWS - 1));
      end
      init_done_q <= init_done_i && clear_done_q;
    end
  end

  // ===========================================================================
  // Lookup commands
  // ===========================================================================

  logic       lk_cmd_wr;
  logic       lk_busy;
  logic       lk_full;
  logic       lk_ok;
  logic       lk_accept;
  logic       lk_refuse;
  logic [2:0] lk_op;
  logic       stage_valid_q;
  logic       stage_clear_q;
  logic       commit_q;
  logic       lk_read_valid_q;

  assign lk_op     = reg_wr_data[2:0];
  assign lk_cmd_wr = reg_wr && wr_name == ADDR_LK_CMD && reg_wr_strb[0];
  assign lk_busy   = commit_pending_q || lk_read_pending_q || commit_busy_i;
  assign lk_full   = (stage_count_i >= 4'(LK_STAGE_DEPTH));

  always_comb begin
    unique case (lk_op)
      LK_OP_STAGE:  lk_ok = !lk_full;
      LK_OP_COMMIT: lk_ok = 1'b1;
      LK_OP_READ:   lk_ok = 1'b1;
      LK_OP_CLEAR:  lk_ok = 1'b1;
      default:      lk_ok = 1'b0;
    endcase
  end

  assign lk_accept = lk_cmd_wr && lk_ok && init_done_q && !lk_busy;
  assign lk_refuse = lk_cmd_wr && !lk_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q     <= 1'b0;
      stage_clear_q     <= 1'b0;
      commit_q          <= 1'b0;
      lk_read_valid_q   <= 1'b0;
      commit_pending_q  <= 1'b0;
      lk_read_pending_q <= 1'b0;
      lk_rd_entry_q     <= '0;
      lk_hash_q         <= '0;
    end else begin
      stage_valid_q   <= lk_accept && lk_op == LK_OP_STAGE;
      commit_q        <= lk_accept && lk_op == LK_OP_COMMIT;
      lk_read_valid_q <= lk_accept && lk_op == LK_OP_READ;
      stage_clear_q   <= lk_accept && lk_op == LK_OP_CLEAR;

      if (commit_done_i) begin
        commit_pending_q <= 1'b0;
      end
      if (lk_accept && lk_op == LK_OP_COMMIT) begin
        commit_pending_q <= 1'b1;
      end

      if (lk_read_done_i) begin
        lk_read_pending_q <= 1'b0;
        lk_rd_entry_q     <= lk_read_entry_i;
      end
      if (lk_accept && lk_op == LK_OP_READ) begin
        lk_read_pending_q <= 1'b1;
      end

      for (int unsigned way = 0; way < LK_WAYS; way++) begin
        lk_hash_q[way] <= sps_h3_pkg::h3_index(2'(way), lk_key);
      end
    end
  end

  assign stage_valid_o   = stage_valid_q;
  assign stage_clear_o   = stage_clear_q;
  assign commit_o        = commit_q;
  assign lk_read_valid_o = lk_read_valid_q;
  assign lk_read_way_o   = lk_way_q;
  assign lk_read_index_o = lk_index_q;

  always_comb begin
    stage_o             = '0;
    stage_o.way         = lk_way_q;
    stage_o.index       = lk_index_q;
    stage_o.entry.valid = lk_valid_q;
    stage_o.entry.key   = lk_key;
    stage_o.entry.flow  = lk_flow_q;
  end

  // ===========================================================================
  // Counter read
  // ===========================================================================

  logic         cnt_start;
  logic [1:0]   cnt_op;
  logic         cnt_req_valid_q;
  cnt_request_t cnt_req_q;

  assign cnt_op    = reg_wr_data[1:0];
  assign cnt_start = reg_wr && wr_name == ADDR_CNT_CMD && reg_wr_strb[0] && !cnt_busy_q
                   && (cnt_op == CNT_OP_READ || cnt_op == CNT_OP_READ_CLEAR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_req_valid_q <= 1'b0;
      cnt_req_q       <= '{group: CNT_GROUP_LEG, default: '0};
      cnt_busy_q      <= 1'b0;
      cnt_data_q      <= '0;
    end else begin
      if (cnt_req_valid_q && cnt_req_ready_i) begin
        cnt_req_valid_q <= 1'b0;
      end
      if (cnt_rsp_valid_i) begin
        cnt_busy_q <= 1'b0;
        cnt_data_q <= cnt_rsp_data_i;
      end
      if (cnt_start) begin
        cnt_req_valid_q <= 1'b1;
        cnt_busy_q      <= 1'b1;
        cnt_req_q.group <= cnt_group_q;
        cnt_req_q.index <= cnt_index_q;
        cnt_req_q.leg   <= cnt_leg_q;
        cnt_req_q.flow  <= cnt_flow_q;
        cnt_req_q.clear <= (cnt_op == CNT_OP_READ_CLEAR);
      end
    end
  end

  assign cnt_req_valid_o = cnt_req_valid_q;
  assign cnt_req_o       = cnt_req_q;

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;
  logic               irq_q;

  always_comb begin
    irq_set                   = irq_event_i;
    irq_set[IRQ_CFG_REFUSED]  = irq_event_i[IRQ_CFG_REFUSED] || flow_refuse || lk_refuse;
    irq_set[IRQ_COMMIT_DONE]  = irq_event_i[IRQ_COMMIT_DONE] || commit_done_i;
    irq_set[IRQ_FLOW_DRAINED] = irq_event_i[IRQ_FLOW_DRAINED] || drained_q;
    irq_clear                 = '0;
    if (reg_wr && wr_name == ADDR_IRQ_STATUS) begin
      irq_clear = reg_wr_data[NUM_IRQ-1:0] & wr_mask[NUM_IRQ-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_mask_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Register images
  // ===========================================================================

  // Sized to every code of the address name, so no read passes its end
  logic [AXIL_DATA_W-1:0] image[2**$bits(reg_addr_e)];

  always_comb begin
    image = '{default: '0};
    image[ADDR_ID]             = ID_VALUE;
    image[ADDR_VERSION]        = VERSION_VALUE;
    image[ADDR_CTRL]           = 32'(rx_enable_q) << CTRL_RX_ENABLE;
    image[ADDR_STATUS]         = 32'(init_done_q) << STATUS_INIT_DONE;
    image[ADDR_BUF_BASE_LO]    = {buf_base_q[31:BUF_BASE_LSB], BUF_BASE_LSB'(0)};
    image[ADDR_BUF_BASE_HI]    = 32'(buf_base_q[AXI_ADDR_W-1:32]);
    image[ADDR_PORT_RATE_LO]   = port_rate_q[31:0];
    image[ADDR_PORT_RATE_HI]   = 32'(port_rate_q[RATE_W-1:32]);
    image[ADDR_PORT_OVERHEAD]  = 32'(port_overhead_q);
    image[ADDR_EGRESS_LATENCY] = 32'(egress_latency_q);
    image[ADDR_RESYNC_K]       = 32'(resync_k_q);
    image[ADDR_STALE_WINDOW]   = stale_window_q;
    image[ADDR_LEG_HOLDOFF]    = leg_holdoff_q;
    image[ADDR_MAP_LIMIT]      = map_limit_q;
    image[ADDR_IRQ_STATUS]     = 32'(irq_status_q);
    image[ADDR_IRQ_MASK]       = 32'(irq_mask_q);
    image[ADDR_FLOW_SEL]       = 32'(flow_sel_q);
    image[ADDR_FLOW_STATUS]    = 32'(flow_status);
    image[ADDR_LK_KEY_IP]      = lk_key_ip_q;
    image[ADDR_LK_KEY_PORT]    = {15'b0, lk_key_leg_q, lk_key_port_q};
    image[ADDR_LK_ENTRY]       = {3'b0, lk_flow_q, 3'b0, lk_valid_q, 2'b0, lk_way_q, 2'b0,
                                  lk_index_q};
    image[ADDR_LK_STATUS]      = (32'(stage_count_i) << LK_ST_COUNT_LSB)
                               | (32'(lk_busy) << LK_ST_BUSY) | (32'(lk_full) << LK_ST_FULL);
    image[ADDR_LK_RD_KEY_IP]   = lk_rd_entry_q.key[47:16];
    image[ADDR_LK_RD_KEY_PORT] = {15'b0, lk_rd_entry_q.key[48], lk_rd_entry_q.key[15:0]};
    image[ADDR_LK_RD_ENTRY]    = {3'b0, lk_rd_entry_q.flow, 3'b0, lk_rd_entry_q.valid, 16'b0};
    image[ADDR_LK_HASH01]      = {6'b0, lk_hash_q[1], 6'b0, lk_hash_q[0]};
    image[ADDR_LK_HASH23]      = {6'b0, lk_hash_q[3], 6'b0, lk_hash_q[2]};
    image[ADDR_CNT_SEL]        = {2'b0, cnt_group_q, 3'b0, cnt_flow_q, 7'b0, cnt_leg_q, 4'b0,
                                  cnt_index_q};
    image[ADDR_CNT_STATUS]     = 32'(cnt_busy_q);
    image[ADDR_CNT_DATA_LO]    = cnt_data_q[31:0];
    image[ADDR_CNT_DATA_HI]    = 32'(cnt_data_q[CNT_W-1:32]);
  end

  always_comb begin
    if (rd_name == ADDR_FLOW_PARAM) begin
      reg_rd_data = param_image(staging_q, param_index(reg_rd_addr));
    end else begin
      reg_rd_data = image[rd_name];
    end
  end

  // Old contents merged with the written byte lanes
  always_comb begin
    logic [AXIL_DATA_W-1:0] old;
    old      = (wr_name == ADDR_FLOW_PARAM) ? param_image(staging_q, param_index(reg_wr_addr))
                                            : image[wr_name];
    wr_value = (old & ~wr_mask) | (reg_wr_data & wr_mask);
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_enable_q      <= 1'b0;
      buf_base_q       <= '0;
      port_rate_q      <= RATE_W'(PORT_RATE_LO_RESET);
      port_overhead_q  <= PORT_OVERHEAD_RESET[7:0];
      egress_latency_q <= '0;
      resync_k_q       <= RESYNC_K_RESET[3:0];
      stale_window_q   <= STALE_WINDOW_RESET;
      leg_holdoff_q    <= LEG_HOLDOFF_RESET;
      map_limit_q      <= MAP_LIMIT_RESET;
      irq_mask_q       <= '0;
      flow_sel_q       <= '0;
      staging_q        <= '0;
      refused_q        <= 1'b0;
      lk_key_ip_q      <= '0;
      lk_key_port_q    <= '0;
      lk_key_leg_q     <= 1'b0;
      lk_index_q       <= '0;
      lk_way_q         <= '0;
      lk_valid_q       <= 1'b0;
      lk_flow_q        <= '0;
      cnt_index_q      <= '0;
      cnt_leg_q        <= 1'b0;
      cnt_flow_q       <= '0;
      cnt_group_q      <= CNT_GROUP_LEG;
    end else begin
      if (reg_wr) begin
        unique case (wr_name)
          ADDR_CTRL:           rx_enable_q <= wr_value[CTRL_RX_ENABLE];
          ADDR_BUF_BASE_LO:    buf_base_q[31:BUF_BASE_LSB] <= wr_value[31:BUF_BASE_LSB];
          ADDR_BUF_BASE_HI:    buf_base_q[AXI_ADDR_W-1:32] <= wr_value[AXI_ADDR_W-33:0];
          ADDR_PORT_RATE_LO:   port_rate_q[31:0] <= wr_value;
          ADDR_PORT_RATE_HI:   port_rate_q[RATE_W-1:32] <= wr_value[RATE_W-33:0];
          ADDR_PORT_OVERHEAD:  port_overhead_q <= wr_value[7:0];
          ADDR_EGRESS_LATENCY: egress_latency_q <= wr_value[15:0];
          ADDR_RESYNC_K:       resync_k_q <= wr_value[3:0];
          ADDR_STALE_WINDOW:   stale_window_q <= wr_value;
          ADDR_LEG_HOLDOFF:    leg_holdoff_q <= wr_value;
          ADDR_MAP_LIMIT:      map_limit_q <= wr_value;
          ADDR_IRQ_MASK:       irq_mask_q <= wr_value[NUM_IRQ-1:0];
          ADDR_FLOW_SEL:       flow_sel_q <= wr_value[FLOW_W-1:0];
          ADDR_FLOW_PARAM: begin
            staging_q <= param_update(staging_q, param_index(reg_wr_addr), wr_value);
          end
          ADDR_LK_KEY_IP:      lk_key_ip_q <= wr_value;
          ADDR_LK_KEY_PORT: begin
            lk_key_port_q <= wr_value[15:0];
            lk_key_leg_q  <= wr_value[LK_PORT_LEG];
          end
          ADDR_LK_ENTRY: begin
            lk_index_q <= wr_value[LK_INDEX_W-1:0];
            lk_way_q   <= wr_value[LK_ENTRY_WAY+:2];
            lk_valid_q <= wr_value[LK_ENTRY_VALID];
            lk_flow_q  <= wr_value[LK_ENTRY_FLOW+:FLOW_W];
          end
          ADDR_CNT_SEL: begin
            cnt_index_q <= wr_value[3:0];
            cnt_leg_q   <= wr_value[CNT_SEL_LEG];
            cnt_flow_q  <= wr_value[CNT_SEL_FLOW+:FLOW_W];
            cnt_group_q <= cnt_group_e'(wr_value[CNT_SEL_GROUP+:2]);
          end
          default: ;
        endcase
      end

      // READ loads the staging registers one cycle after the command
      if (shadow_read_q) begin
        staging_q <= flow_params_t'(shadow_rd_data);
      end

      if (flow_refuse || lk_refuse) begin
        refused_q <= 1'b1;
      end else if (flow_accept || lk_accept) begin
        refused_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  always_comb begin
    cfg_o                = '0;
    cfg_o.rx_enable      = rx_enable_q;
    cfg_o.buf_base       = {buf_base_q, BUF_BASE_LSB'(0)};
    cfg_o.port_rate      = port_rate_q;
    cfg_o.port_overhead  = port_overhead_q;
    cfg_o.egress_latency = egress_latency_q;
    cfg_o.resync_k       = resync_k_q;
    cfg_o.stale_window   = stale_window_q;
    cfg_o.leg_holdoff    = leg_holdoff_q;
    cfg_o.map_limit      = map_limit_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  `SPS_ASSERT_HANDSHAKE(a_regs_cmd, cmd_valid_o, cmd_ready_i, cmd_o)
  `SPS_ASSERT_HANDSHAKE(a_regs_cnt_req, cnt_req_valid_o, cnt_req_ready_i, cnt_req_o)
  `SPS_ASSERT_KNOWN(a_regs_valid_known, {cmd_valid_o, param_valid_o, stage_valid_o,
                                         stage_clear_o, commit_o, lk_read_valid_o,
                                         cnt_req_valid_o, irq_o})

  // Command pulses
  `SPS_ASSERT(a_regs_param_pulse, param_valid_o |=> !param_valid_o)
  `SPS_ASSERT(a_regs_stage_pulse, stage_valid_o |=> !stage_valid_o)
  `SPS_ASSERT(a_regs_commit_pulse, commit_o |=> !commit_o)

  // Selected-flow views rely on this spacing
  `SPS_ASSERT(a_regs_write_spacing, reg_wr |-> !$past(reg_wr) && !$past(reg_wr, 2))

  // Responses only to requests
  `SPS_ASSERT(a_regs_disable_done, disable_done_valid_i |-> disabling_q[disable_done_flow_i])
  `SPS_ASSERT(a_regs_cnt_rsp, cnt_rsp_valid_i |-> cnt_busy_q && !cnt_req_valid_q)
  `SPS_ASSERT(a_regs_lk_read_done, lk_read_done_i |-> lk_read_pending_q)
  `SPS_ASSERT(a_regs_commit_done, commit_done_i |-> commit_pending_q)

  // Accepted flow commands respect the refusal rules
  `SPS_ASSERT(a_regs_enable_rule, do_enable |-> !enabled_q[flow_sel_q] && !busy_q[flow_sel_q])
  `SPS_ASSERT(a_regs_write_rule, do_write |-> !enabled_q[flow_sel_q] && !busy_q[flow_sel_q])
  `SPS_ASSERT(a_regs_disable_rule, do_disable |-> enabled_q[flow_sel_q])

  // An event wins over a clear in the same cycle
  `SPS_ASSERT(a_regs_irq_set_wins, irq_set != '0
                                   |=> (irq_status_q & $past(irq_set)) == $past(irq_set))

  // Interrupt output follows status and mask
  `SPS_ASSERT(a_regs_irq, irq_o == $past(|(irq_status_q & irq_mask_q)))

  `SPS_COVER(c_regs_refused, flow_refuse)
  `SPS_COVER(c_regs_drained, drained_q)
  `SPS_COVER(c_regs_cmd_stall, cmd_valid_o && !cmd_ready_i)
  `SPS_COVER(c_regs_irq_set_clear, irq_set != '0 && irq_clear != '0)

  // verilog_format: on

endmodule
