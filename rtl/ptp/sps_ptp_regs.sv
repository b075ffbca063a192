// =============================================================================
// sps_ptp_regs.sv : PTP core registers, record readout and interrupt
// =============================================================================

module sps_ptp_regs
  import sps_ptp_pkg::*;
  import sps_ptp_reg_pkg::*;
  import sps_ptp_regs_pkg::*;
#(
  parameter  int unsigned PORTS   = 4,
  localparam int unsigned SOURCES = 2 * PORTS + EXT_INPUTS,
  localparam int unsigned COUNT_W = $clog2(RECORD_QUEUE_DEPTH + 1)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // AXI4-Lite
  input  logic [AXIL_ADDR_W-1:0]        s_axil_awaddr_i,
  input  logic [2:0]                    s_axil_awprot_i,
  input  logic                          s_axil_awvalid_i,
  output logic                          s_axil_awready_o,
  input  logic [AXIL_DATA_W-1:0]        s_axil_wdata_i,
  input  logic [3:0]                    s_axil_wstrb_i,
  input  logic                          s_axil_wvalid_i,
  output logic                          s_axil_wready_o,
  output logic [1:0]                    s_axil_bresp_o,
  output logic                          s_axil_bvalid_o,
  input  logic                          s_axil_bready_i,
  input  logic [AXIL_ADDR_W-1:0]        s_axil_araddr_i,
  input  logic [2:0]                    s_axil_arprot_i,
  input  logic                          s_axil_arvalid_i,
  output logic                          s_axil_arready_o,
  output logic [AXIL_DATA_W-1:0]        s_axil_rdata_o,
  output logic [1:0]                    s_axil_rresp_o,
  output logic                          s_axil_rvalid_o,
  input  logic                          s_axil_rready_i,

  // Configuration
  output ptp_port_cfg_t [PORTS-1:0]     port_cfg_o,
  output ptp_clock_cfg_t                clock_cfg_o,
  output ptp_perout_cfg_t               perout_cfg_o,
  output ptp_ext_cfg_t                  ext_cfg_o,
  output ptp_match_cfg_t                match_cfg_o,
  output ptp_servo_cfg_t                servo_cfg_o,
  output logic                          match_clear_o,

  // Clock commands and status
  output logic                          clock_cmd_valid_o,
  output ptp_clock_cmd_t                clock_cmd_o,
  output logic                          perout_arm_o,
  output logic                          perout_disarm_o,
  input  logic                          perout_armed_i,
  input  logic [EPOCH_W-1:0]            epoch_i,
  input  ptp_tod_t                      snapshot_tod_i,
  input  logic [SYS_W-1:0]              snapshot_sys_i,

  // Servo status
  input  ptp_servo_state_e              servo_state_i,
  input  logic                          filter_loaded_i,
  input  logic [CF_W-1:0]               offset_i,
  input  logic [CF_W-1:0]               delay_i,
  input  logic [FREQ_W-1:0]             integral_i,
  input  logic [FREQ_W-1:0]             servo_freq_i,

  // Record queue
  input  logic                          head_valid_i,
  input  ptp_record_t                   head_i,
  output logic                          pop_o,
  input  logic [COUNT_W-1:0]            record_count_i,
  input  logic [SOURCES-1:0]            record_drop_i,

  // Counted events
  input  logic [PORTS-1:0]              rx_event_i,
  input  logic [PORTS-1:0]              rx_general_i,
  input  ptp_rx_ignore_t [PORTS-1:0]    rx_ignore_i,
  input  logic [PORTS-1:0]              tx_event_i,
  input  logic [PORTS-1:0]              tx_one_step_i,
  input  logic [PORTS-1:0]              tx_one_step_ethernet_i,
  input  logic [PORTS-1:0]              tx_reset_drop_i,
  input  ptp_match_events_t             match_events_i,
  input  ptp_servo_events_t             servo_events_i,
  input  ptp_clock_events_t             clock_events_i,
  input  logic [EXT_INPUTS-1:0]         ext_event_i,

  output logic                          irq_o
);

  `include "sps_assert.svh"

  localparam logic [FREQ_MAX_W-1:0] FREQ_MAX_RESET_VALUE = FREQ_MAX_W'(FREQ_MAX_RESET);

  // ===========================================================================
  // Bus front end
  // ===========================================================================

  logic                   reg_wr;
  logic [AXIL_ADDR_W-1:2] reg_wr_addr;
  logic [AXIL_DATA_W-1:0] reg_wr_data;
  logic [3:0]             reg_wr_strb;
  logic                   reg_wr_error;
  logic                   reg_rd;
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
    .reg_rd_o         (reg_rd),
    .reg_rd_addr_o    (reg_rd_addr),
    .reg_rd_data_i    (reg_rd_data),
    .reg_rd_error_i   (reg_rd_error)
  );

  // ===========================================================================
  // Address decode
  // ===========================================================================

  reg_sel_t               wr_sel;
  reg_sel_t               rd_sel;
  logic [AXIL_DATA_W-1:0] wr_mask;
  logic [AXIL_DATA_W-1:0] wr_masked;
  logic [AXIL_DATA_W-1:0] wr_value;
  logic                   wr_lane0;

  assign wr_sel    = decode(reg_wr_addr, PORTS);
  assign rd_sel    = decode(reg_rd_addr, PORTS);
  assign wr_lane0  = reg_wr_strb[0];
  assign wr_masked = reg_wr_data & wr_mask;

  for (genvar lane = 0; lane < 4; lane++) begin : g_wr_mask
    assign wr_mask[8*lane+:8] = {8{reg_wr_strb[lane]}};
  end

  // ===========================================================================
  // Register state
  // ===========================================================================

  // Interrupt
  logic [IRQ_BITS-1:0]                  irq_status_q;
  logic [IRQ_BITS-1:0]                  irq_mask_q;

  // Clock
  logic [SEC_W-1:0]                     clock_sec_q;
  logic [NS_W-1:0]                      clock_ns_q;
  logic [FRAC_W-1:0]                    clock_frac_q;
  logic [INC_W-1:0]                     nominal_inc_q;
  logic [FREQ_W-1:0]                    freq_q;
  logic [FREQ_MAX_W-1:0]                freq_max_q;
  logic [15:0]                          pps_width_q;

  // Periodic output, staged until ARM
  ptp_perout_cfg_t                      perout_stage_q;
  ptp_perout_cfg_t                      perout_cfg_q;

  // External events
  logic [EXT_INPUTS-1:0]                ext_enable_q;
  logic [EXT_INPUTS-1:0][LAT_W-1:0]     ext_corr_q;

  // Ports
  logic [PORTS-1:0][4:0]                port_ctrl_q;
  logic [PORTS-1:0][LAT_W-1:0]          rx_corr_q;
  logic [PORTS-1:0][LAT_W-1:0]          tx_corr_q;

  // Matcher and servo
  logic                                 servo_enable_q;
  logic                                 step_in_lock_q;
  logic [PORT_W-1:0]                    slave_port_q;
  logic [7:0]                           domain_q;
  logic [63:0]                          parent_id_q;
  logic [15:0]                          parent_port_q;
  logic [63:0]                          own_id_q;
  logic [15:0]                          own_port_q;
  logic [15:0]                          kp_q;
  logic [15:0]                          ki_q;
  logic [5:0]                           gain_shift_q;
  logic [2:0]                           filter_shift_q;
  logic [31:0]                          step_threshold_q;
  logic [31:0]                          lock_threshold_q;
  logic [31:0]                          unlock_threshold_q;
  logic [31:0]                          outlier_threshold_q;
  logic [7:0]                           lock_count_q;
  logic [31:0]                          holdover_timeout_q;
  logic [31:0]                          initial_delay_q;
  logic [31:0]                          offset_lo_q;
  logic [31:0]                          delay_lo_q;

  // Record latch
  logic                                 latch_valid_q;
  ptp_record_t                          latch_q;

  // ===========================================================================
  // Register images
  // ===========================================================================

  // Every register but the record words and the counters, by unit and name
  localparam int unsigned       IMAGE_KEY_W = PORT_W + $bits(reg_name_e);
  localparam logic [PORT_W-1:0] UNIT0       = '0;

  logic [31:0] image [2**IMAGE_KEY_W];

  always_comb begin
    image = '{default: '0};
    image[{UNIT0, NAME_ID}]                 = PTP_ID_VALUE;
    image[{UNIT0, NAME_VERSION}]            = PTP_VERSION_VALUE;
    image[{UNIT0, NAME_CONFIG}]             = 32'(PORTS) << CONFIG_PORTS_LSB;
    image[{UNIT0, NAME_IRQ_STATUS}]         = 32'(irq_status_q);
    image[{UNIT0, NAME_IRQ_MASK}]           = 32'(irq_mask_q);
    image[{UNIT0, NAME_CLOCK_SEC_HI}]       = 32'(clock_sec_q[SEC_W-1:32]);
    image[{UNIT0, NAME_CLOCK_SEC_LO}]       = clock_sec_q[31:0];
    image[{UNIT0, NAME_CLOCK_NS}]           = 32'(clock_ns_q);
    image[{UNIT0, NAME_CLOCK_FRAC}]         = clock_frac_q;
    image[{UNIT0, NAME_NOMINAL_INC_HI}]     = 32'(nominal_inc_q[INC_W-1:32]);
    image[{UNIT0, NAME_NOMINAL_INC_LO}]     = nominal_inc_q[31:0];
    image[{UNIT0, NAME_FREQ}]               = freq_q;
    image[{UNIT0, NAME_FREQ_MAX}]           = 32'(freq_max_q);
    image[{UNIT0, NAME_EPOCH}]              = 32'(epoch_i);
    image[{UNIT0, NAME_SNAP_SEC_HI}]        = 32'(snapshot_tod_i.sec[SEC_W-1:32]);
    image[{UNIT0, NAME_SNAP_SEC_LO}]        = snapshot_tod_i.sec[31:0];
    image[{UNIT0, NAME_SNAP_NS}]            = 32'(snapshot_tod_i.ns);
    image[{UNIT0, NAME_SNAP_FRAC}]          = snapshot_tod_i.frac;
    image[{UNIT0, NAME_SNAP_SYS_HI}]        = 32'(snapshot_sys_i[SYS_W-1:64]);
    image[{UNIT0, NAME_SNAP_SYS_MID}]       = snapshot_sys_i[63:32];
    image[{UNIT0, NAME_SNAP_SYS_FRAC}]      = snapshot_sys_i[31:0];
    image[{UNIT0, NAME_PPS_WIDTH}]          = 32'(pps_width_q);
    image[{UNIT0, NAME_PEROUT_CTRL}]        = 32'(perout_armed_i) << PEROUT_CTRL_ARMED;
    image[{UNIT0, NAME_PEROUT_SEC_HI}]      = 32'(perout_stage_q.start_sec[SEC_W-1:32]);
    image[{UNIT0, NAME_PEROUT_SEC_LO}]      = perout_stage_q.start_sec[31:0];
    image[{UNIT0, NAME_PEROUT_NS}]          = 32'(perout_stage_q.start_ns);
    image[{UNIT0, NAME_PEROUT_PERIOD_NS}]   = perout_stage_q.period_ns;
    image[{UNIT0, NAME_PEROUT_PERIOD_FRAC}] = {perout_stage_q.period_den,
                                               perout_stage_q.period_num};
    image[{UNIT0, NAME_PEROUT_WIDTH}]       = 32'(perout_stage_q.width);
    image[{UNIT0, NAME_EXT_CTRL}]           = 32'(ext_enable_q) << EXT_CTRL_ENABLE_LSB;
    image[{UNIT0, NAME_SERVO_CTRL}]         = (32'(servo_enable_q) << SERVO_CTRL_ENABLE)
                                            | (32'(step_in_lock_q) << SERVO_CTRL_STEP_IN_LOCK);
    image[{UNIT0, NAME_SLAVE_PORT}]         = 32'(slave_port_q);
    image[{UNIT0, NAME_DOMAIN}]             = 32'(domain_q);
    image[{UNIT0, NAME_PARENT_ID_HI}]       = parent_id_q[63:32];
    image[{UNIT0, NAME_PARENT_ID_LO}]       = parent_id_q[31:0];
    image[{UNIT0, NAME_PARENT_PORT}]        = 32'(parent_port_q);
    image[{UNIT0, NAME_OWN_ID_HI}]          = own_id_q[63:32];
    image[{UNIT0, NAME_OWN_ID_LO}]          = own_id_q[31:0];
    image[{UNIT0, NAME_OWN_PORT}]           = 32'(own_port_q);
    image[{UNIT0, NAME_SERVO_KP}]           = 32'(kp_q);
    image[{UNIT0, NAME_SERVO_KI}]           = 32'(ki_q);
    image[{UNIT0, NAME_SERVO_SHIFT}]        = (32'(gain_shift_q) << SERVO_SHIFT_GAIN_LSB)
                                            | (32'(filter_shift_q) << SERVO_SHIFT_FILTER_LSB);
    image[{UNIT0, NAME_STEP_THRESHOLD}]     = step_threshold_q;
    image[{UNIT0, NAME_LOCK_THRESHOLD}]     = lock_threshold_q;
    image[{UNIT0, NAME_UNLOCK_THRESHOLD}]   = unlock_threshold_q;
    image[{UNIT0, NAME_OUTLIER_THRESHOLD}]  = outlier_threshold_q;
    image[{UNIT0, NAME_LOCK_COUNT}]         = 32'(lock_count_q);
    image[{UNIT0, NAME_HOLDOVER_TIMEOUT}]   = holdover_timeout_q;
    image[{UNIT0, NAME_INITIAL_DELAY}]      = initial_delay_q;
    image[{UNIT0, NAME_SERVO_STATUS}]       = (32'(servo_state_i) << SERVO_STATUS_STATE_LSB)
                                            | (32'(filter_loaded_i) << SERVO_STATUS_LOADED);
    image[{UNIT0, NAME_SERVO_OFFSET_HI}]    = offset_i[63:32];
    image[{UNIT0, NAME_SERVO_OFFSET_LO}]    = offset_lo_q;
    image[{UNIT0, NAME_SERVO_DELAY_HI}]     = delay_i[63:32];
    image[{UNIT0, NAME_SERVO_DELAY_LO}]     = delay_lo_q;
    image[{UNIT0, NAME_SERVO_FREQ}]         = servo_freq_i;
    image[{UNIT0, NAME_SERVO_INTEGRAL}]     = integral_i;
    image[{UNIT0, NAME_RECORD_STATUS}]      = 32'(record_count_i) << RECORD_STATUS_COUNT_LSB;
    for (int unsigned ext = 0; ext < EXT_INPUTS; ext++) begin
      image[{PORT_W'(ext), NAME_EXT_CORR_LO}] = ext_corr_q[ext][31:0];
      image[{PORT_W'(ext), NAME_EXT_CORR_HI}] = 32'(ext_corr_q[ext][LAT_W-1:32]);
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      image[{PORT_W'(port), NAME_PORT_CTRL}]       = 32'(port_ctrl_q[port]);
      image[{PORT_W'(port), NAME_PORT_RX_CORR_LO}] = rx_corr_q[port][31:0];
      image[{PORT_W'(port), NAME_PORT_RX_CORR_HI}] = 32'(rx_corr_q[port][LAT_W-1:32]);
      image[{PORT_W'(port), NAME_PORT_TX_CORR_LO}] = tx_corr_q[port][31:0];
      image[{PORT_W'(port), NAME_PORT_TX_CORR_HI}] = 32'(tx_corr_q[port][LAT_W-1:32]);
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  logic [31:0] counter_data;
  logic        record_read;

  always_comb begin
    unique case (rd_sel.name)
      NAME_RECORD_WORD: begin
        if (rd_sel.unit == '0) begin
          reg_rd_data = head_valid_i ? record_word(1'b1, head_i, 3'd0) : '0;
        end else begin
          reg_rd_data = record_word(latch_valid_q, latch_q, rd_sel.unit);
        end
      end
      NAME_PORT_COUNTER,
      NAME_CORE_COUNTER: reg_rd_data = counter_data;
      default:           reg_rd_data = image[{rd_sel.unit, rd_sel.name}];
    endcase
  end

  assign reg_rd_error = (rd_sel.name == NAME_NONE);
  assign record_read  = reg_rd && rd_sel.name == NAME_RECORD_WORD && rd_sel.unit == '0;

  // Old contents merged with the written byte lanes
  assign wr_value = (image[{wr_sel.unit, wr_sel.name}] & ~wr_mask) | (reg_wr_data & wr_mask);

  // ===========================================================================
  // Refusals
  // ===========================================================================

  ptp_clock_cmd_e clock_code;
  logic           perout_arm;
  logic           perout_disarm;
  logic           refuse;
  logic           wr_ok;

  assign clock_code    = ptp_clock_cmd_e'(wr_masked[CLOCK_CMD_CODE_LSB+:2]);
  assign perout_arm    = wr_masked[PEROUT_CTRL_ARM];
  assign perout_disarm = wr_masked[PEROUT_CTRL_DISARM];

  sps_ptp_regs_refuse #(
    .PORTS (PORTS)
  ) u_refuse (
    .name_i          (wr_sel.name),
    .lane0_i         (wr_lane0),
    .clock_code_i    (clock_code),
    .perout_arm_i    (perout_arm),
    .perout_disarm_i (perout_disarm),
    .freq_max_i      (wr_value[FREQ_MAX_W-1:0]),
    .slave_port_i    (wr_value[PORT_W-1:0]),
    .clock_ns_i      (clock_ns_q),
    .servo_enable_i  (servo_enable_q),
    .perout_stage_i  (perout_stage_q),
    .refuse_o        (refuse)
  );

  assign reg_wr_error = (wr_sel.name == NAME_NONE) || refuse;
  assign wr_ok        = reg_wr && !reg_wr_error;

  // ===========================================================================
  // Commands
  // ===========================================================================

  logic           clock_cmd;
  logic           clock_cmd_valid_q;
  ptp_clock_cmd_t clock_cmd_q;
  logic           sw_step_q;
  logic           perout_arm_q;
  logic           perout_disarm_q;
  logic           match_clear_q;
  logic           match_write;
  logic           pop_q;

  assign clock_cmd = wr_ok && wr_sel.name == NAME_CLOCK_CMD && wr_lane0;

  always_comb begin
    unique case (wr_sel.name)
      NAME_SLAVE_PORT,
      NAME_DOMAIN,
      NAME_PARENT_ID_HI,
      NAME_PARENT_ID_LO,
      NAME_PARENT_PORT,
      NAME_OWN_ID_HI,
      NAME_OWN_ID_LO,
      NAME_OWN_PORT: match_write = wr_ok;
      default:       match_write = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_cmd_valid_q  <= 1'b0;
      clock_cmd_q        <= '{cmd: CLOCK_CMD_SET, default: '0};
      sw_step_q          <= 1'b0;
      perout_arm_q       <= 1'b0;
      perout_disarm_q    <= 1'b0;
      perout_cfg_q       <= '0;
      match_clear_q      <= 1'b0;
      pop_q              <= 1'b0;
      latch_valid_q      <= 1'b0;
      latch_q            <= '0;
      offset_lo_q        <= '0;
      delay_lo_q         <= '0;
    end else begin
      clock_cmd_valid_q <= clock_cmd;
      sw_step_q         <= clock_cmd && (clock_code == CLOCK_CMD_SET
                                         || clock_code == CLOCK_CMD_STEP);
      if (clock_cmd) begin
        clock_cmd_q.cmd   <= clock_code;
        clock_cmd_q.value <= '{sec: clock_sec_q, ns: clock_ns_q, frac: clock_frac_q};
        clock_cmd_q.freq  <= freq_q;
      end

      perout_arm_q    <= wr_ok && wr_sel.name == NAME_PEROUT_CTRL && perout_arm;
      perout_disarm_q <= wr_ok && wr_sel.name == NAME_PEROUT_CTRL && perout_disarm;
      if (wr_ok && wr_sel.name == NAME_PEROUT_CTRL && perout_arm) begin
        perout_cfg_q <= perout_stage_q;
      end

      match_clear_q <= match_write;

      // Reading word 0 latches the head and pops it one cycle later, before
      // the next read can arrive
      pop_q <= record_read && head_valid_i;
      if (record_read) begin
        latch_valid_q <= head_valid_i;
        latch_q       <= head_valid_i ? head_i : '0;
      end

      // Reading the high half holds the low half for the next read
      if (reg_rd && rd_sel.name == NAME_SERVO_OFFSET_HI) begin
        offset_lo_q <= offset_i[31:0];
      end
      if (reg_rd && rd_sel.name == NAME_SERVO_DELAY_HI) begin
        delay_lo_q <= delay_i[31:0];
      end
    end
  end

  assign clock_cmd_valid_o = clock_cmd_valid_q;
  assign clock_cmd_o       = clock_cmd_q;
  assign perout_arm_o      = perout_arm_q;
  assign perout_disarm_o   = perout_disarm_q;
  assign match_clear_o     = match_clear_q;
  assign pop_o             = pop_q;

  // ===========================================================================
  // Register writes
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_mask_q          <= '0;
      clock_sec_q         <= '0;
      clock_ns_q          <= '0;
      clock_frac_q        <= '0;
      nominal_inc_q       <= NOMINAL_INC_RESET;
      freq_q              <= '0;
      freq_max_q          <= FREQ_MAX_RESET_VALUE;
      pps_width_q         <= PPS_WIDTH_RESET[15:0];
      perout_stage_q      <= '0;
      ext_enable_q        <= '0;
      ext_corr_q          <= '0;
      port_ctrl_q         <= '0;
      rx_corr_q           <= '0;
      tx_corr_q           <= '0;
      servo_enable_q      <= 1'b0;
      step_in_lock_q      <= 1'b0;
      slave_port_q        <= '0;
      domain_q            <= '0;
      parent_id_q         <= '0;
      parent_port_q       <= '0;
      own_id_q            <= '0;
      own_port_q          <= '0;
      kp_q                <= SERVO_KP_RESET[15:0];
      ki_q                <= SERVO_KI_RESET[15:0];
      gain_shift_q        <= SERVO_SHIFT_RESET[SERVO_SHIFT_GAIN_LSB+:6];
      filter_shift_q      <= SERVO_SHIFT_RESET[SERVO_SHIFT_FILTER_LSB+:3];
      step_threshold_q    <= STEP_THRESHOLD_RESET;
      lock_threshold_q    <= LOCK_THRESHOLD_RESET;
      unlock_threshold_q  <= UNLOCK_THRESHOLD_RESET;
      outlier_threshold_q <= OUTLIER_THRESHOLD_RESET;
      lock_count_q        <= LOCK_COUNT_RESET[7:0];
      holdover_timeout_q  <= HOLDOVER_TIMEOUT_RESET;
      initial_delay_q     <= '0;
    end else if (wr_ok) begin
      unique case (wr_sel.name)
        NAME_IRQ_MASK:           irq_mask_q <= wr_value[IRQ_BITS-1:0];
        NAME_CLOCK_SEC_HI:       clock_sec_q[SEC_W-1:32] <= wr_value[SEC_W-33:0];
        NAME_CLOCK_SEC_LO:       clock_sec_q[31:0] <= wr_value;
        NAME_CLOCK_NS:           clock_ns_q <= wr_value[NS_W-1:0];
        NAME_CLOCK_FRAC:         clock_frac_q <= wr_value;
        NAME_NOMINAL_INC_HI:     nominal_inc_q[INC_W-1:32] <= wr_value[INC_W-33:0];
        NAME_NOMINAL_INC_LO:     nominal_inc_q[31:0] <= wr_value;
        NAME_FREQ:               freq_q <= wr_value;
        NAME_FREQ_MAX:           freq_max_q <= wr_value[FREQ_MAX_W-1:0];
        NAME_PPS_WIDTH:          pps_width_q <= wr_value[15:0];
        NAME_PEROUT_SEC_HI:      perout_stage_q.start_sec[SEC_W-1:32] <= wr_value[SEC_W-33:0];
        NAME_PEROUT_SEC_LO:      perout_stage_q.start_sec[31:0] <= wr_value;
        NAME_PEROUT_NS:          perout_stage_q.start_ns <= wr_value[NS_W-1:0];
        NAME_PEROUT_PERIOD_NS:   perout_stage_q.period_ns <= wr_value;
        NAME_PEROUT_PERIOD_FRAC: begin
          perout_stage_q.period_num <= wr_value[PEROUT_FRAC_NUM_LSB+:16];
          perout_stage_q.period_den <= wr_value[PEROUT_FRAC_DEN_LSB+:16];
        end
        NAME_PEROUT_WIDTH:       perout_stage_q.width <= wr_value[15:0];
        NAME_EXT_CTRL:           ext_enable_q <= wr_value[EXT_CTRL_ENABLE_LSB+:EXT_INPUTS];
        NAME_EXT_CORR_LO:        ext_corr_q[wr_sel.unit[0]][31:0] <= wr_value;
        NAME_EXT_CORR_HI:        ext_corr_q[wr_sel.unit[0]][LAT_W-1:32] <= wr_value[LAT_W-33:0];
        NAME_PORT_CTRL:          port_ctrl_q[wr_sel.unit] <= wr_value[4:0];
        NAME_PORT_RX_CORR_LO:    rx_corr_q[wr_sel.unit][31:0] <= wr_value;
        NAME_PORT_RX_CORR_HI:    rx_corr_q[wr_sel.unit][LAT_W-1:32] <= wr_value[LAT_W-33:0];
        NAME_PORT_TX_CORR_LO:    tx_corr_q[wr_sel.unit][31:0] <= wr_value;
        NAME_PORT_TX_CORR_HI:    tx_corr_q[wr_sel.unit][LAT_W-1:32] <= wr_value[LAT_W-33:0];
        NAME_SERVO_CTRL: begin
          servo_enable_q <= wr_value[SERVO_CTRL_ENABLE];
          step_in_lock_q <= wr_value[SERVO_CTRL_STEP_IN_LOCK];
        end
        NAME_SLAVE_PORT:         slave_port_q <= wr_value[PORT_W-1:0];
        NAME_DOMAIN:             domain_q <= wr_value[7:0];
        NAME_PARENT_ID_HI:       parent_id_q[63:32] <= wr_value;
        NAME_PARENT_ID_LO:       parent_id_q[31:0] <= wr_value;
        NAME_PARENT_PORT:        parent_port_q <= wr_value[15:0];
        NAME_OWN_ID_HI:          own_id_q[63:32] <= wr_value;
        NAME_OWN_ID_LO:          own_id_q[31:0] <= wr_value;
        NAME_OWN_PORT:           own_port_q <= wr_value[15:0];
        NAME_SERVO_KP:           kp_q <= wr_value[15:0];
        NAME_SERVO_KI:           ki_q <= wr_value[15:0];
        NAME_SERVO_SHIFT: begin
          gain_shift_q   <= wr_value[SERVO_SHIFT_GAIN_LSB+:6];
          filter_shift_q <= wr_value[SERVO_SHIFT_FILTER_LSB+:3];
        end
        NAME_STEP_THRESHOLD:     step_threshold_q <= wr_value;
        NAME_LOCK_THRESHOLD:     lock_threshold_q <= wr_value;
        NAME_UNLOCK_THRESHOLD:   unlock_threshold_q <= wr_value;
        NAME_OUTLIER_THRESHOLD:  outlier_threshold_q <= wr_value;
        NAME_LOCK_COUNT:         lock_count_q <= wr_value[7:0];
        NAME_HOLDOVER_TIMEOUT:   holdover_timeout_q <= wr_value;
        NAME_INITIAL_DELAY:      initial_delay_q <= wr_value;
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_cfg_o[port].rx_enable     = port_ctrl_q[port][PORT_CTRL_RX_ENABLE];
      port_cfg_o[port].tx_enable     = port_ctrl_q[port][PORT_CTRL_TX_ENABLE];
      port_cfg_o[port].ethernet      = port_ctrl_q[port][PORT_CTRL_ETHERNET];
      port_cfg_o[port].udp_ipv4      = port_ctrl_q[port][PORT_CTRL_UDP_IPV4];
      port_cfg_o[port].one_step      = port_ctrl_q[port][PORT_CTRL_ONE_STEP];
      port_cfg_o[port].rx_correction = rx_corr_q[port];
      port_cfg_o[port].tx_correction = tx_corr_q[port];
    end

    clock_cfg_o.nominal_inc  = nominal_inc_q;
    clock_cfg_o.freq_max     = freq_max_q;
    clock_cfg_o.pps_width    = pps_width_q;
    clock_cfg_o.servo_enable = servo_enable_q;

    ext_cfg_o.enable     = ext_enable_q;
    ext_cfg_o.correction = ext_corr_q;

    match_cfg_o.slave_port  = slave_port_q;
    match_cfg_o.domain      = domain_q;
    match_cfg_o.parent_port = {parent_id_q, parent_port_q};
    match_cfg_o.own_port    = {own_id_q, own_port_q};

    servo_cfg_o.enable            = servo_enable_q;
    servo_cfg_o.step_in_lock      = step_in_lock_q;
    servo_cfg_o.kp                = kp_q;
    servo_cfg_o.ki                = ki_q;
    servo_cfg_o.gain_shift        = gain_shift_q;
    servo_cfg_o.filter_shift      = filter_shift_q;
    servo_cfg_o.step_threshold    = step_threshold_q;
    servo_cfg_o.lock_threshold    = lock_threshold_q;
    servo_cfg_o.unlock_threshold  = unlock_threshold_q;
    servo_cfg_o.outlier_threshold = outlier_threshold_q;
    servo_cfg_o.lock_count        = lock_count_q;
    servo_cfg_o.holdover_timeout  = holdover_timeout_q;
    servo_cfg_o.initial_delay     = initial_delay_q;
    servo_cfg_o.freq_max          = freq_max_q;
  end

  assign perout_cfg_o = perout_cfg_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [PORTS-1:0][PORT_COUNTERS-1:0] port_event;
  logic [CORE_COUNTERS-1:0][1:0]       core_event;
  logic [IRQ_BITS-1:0]                 irq_event;
  logic [PORTS-1:0][PORT_COUNTERS-1:0] port_clear;
  logic [CORE_COUNTERS-1:0]            core_clear;

  sps_ptp_regs_events #(
    .PORTS (PORTS)
  ) u_events (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .rx_event_i             (rx_event_i),
    .rx_general_i           (rx_general_i),
    .rx_ignore_i            (rx_ignore_i),
    .tx_event_i             (tx_event_i),
    .tx_one_step_i          (tx_one_step_i),
    .tx_one_step_ethernet_i (tx_one_step_ethernet_i),
    .tx_reset_drop_i        (tx_reset_drop_i),
    .match_events_i         (match_events_i),
    .servo_events_i         (servo_events_i),
    .clock_events_i         (clock_events_i),
    .ext_event_i            (ext_event_i),
    .record_drop_i          (record_drop_i),
    .head_valid_i           (head_valid_i),
    .sw_step_i              (sw_step_q),
    .port_event_o           (port_event),
    .core_event_o           (core_event),
    .irq_event_o            (irq_event)
  );

  always_comb begin
    port_clear = '0;
    core_clear = '0;
    if (wr_ok && wr_sel.name == NAME_PORT_COUNTER) begin
      port_clear[wr_sel.unit][wr_sel.index[3:0]] = 1'b1;
    end
    if (wr_ok && wr_sel.name == NAME_CORE_COUNTER) begin
      core_clear[wr_sel.index] = 1'b1;
    end
  end

  sps_ptp_counters #(
    .PORTS (PORTS)
  ) u_counters (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .port_event_i (port_event),
    .core_event_i (core_event),
    .port_clear_i (port_clear),
    .core_clear_i (core_clear),
    .read_core_i  (rd_sel.name == NAME_CORE_COUNTER),
    .read_port_i  (rd_sel.unit),
    .read_index_i (rd_sel.index),
    .read_data_o  (counter_data)
  );

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [IRQ_BITS-1:0] irq_clear;
  logic                irq_q;

  always_comb begin
    irq_clear = '0;
    if (wr_ok && wr_sel.name == NAME_IRQ_STATUS) begin
      irq_clear = wr_masked[IRQ_BITS-1:0];
    end
  end

  // A status bit set in the cycle of its clear stays set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      irq_q        <= |(irq_status_q & irq_mask_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  `SPS_ASSERT_KNOWN(a_ptp_regs_known, {clock_cmd_valid_o, perout_arm_o, perout_disarm_o,
                                       match_clear_o, pop_o, irq_o})

  // Commands are single-cycle pulses, and the record pop lands before the
  // next read of the queue
  `SPS_ASSERT(a_ptp_regs_cmd_pulse, clock_cmd_valid_o |=> !clock_cmd_valid_o)
  `SPS_ASSERT(a_ptp_regs_clear_pulse, match_clear_o |=> !match_clear_o)
  `SPS_ASSERT(a_ptp_regs_pop_spacing, record_read |-> !pop_q)
  `SPS_ASSERT(a_ptp_regs_pop_valid, pop_o |-> head_valid_i)

  // Refused commands leave the clock alone
  `SPS_ASSERT(a_ptp_regs_set_range, clock_cmd_valid_o && clock_cmd_o.cmd != CLOCK_CMD_SNAPSHOT
                                    && clock_cmd_o.cmd != CLOCK_CMD_FREQ
                                    |-> clock_cmd_o.value.ns < NS_PER_SEC)
  `SPS_ASSERT(a_ptp_regs_freq_disabled, clock_cmd_valid_o && clock_cmd_o.cmd == CLOCK_CMD_FREQ
                                        |-> !servo_enable_q)
  `SPS_ASSERT(a_ptp_regs_perout_valid, perout_arm_o
                                       |-> perout_cfg_o.start_ns < NS_PER_SEC)
  `SPS_ASSERT(a_ptp_regs_freq_max, 32'(freq_max_q) <= 32'(FREQ_MAX_LIMIT))
  `SPS_ASSERT(a_ptp_regs_perout_arm, perout_arm_o |-> perout_cfg_o.period_num == '0
                                     || perout_cfg_o.period_num < perout_cfg_o.period_den)
  `SPS_ASSERT(a_ptp_regs_slave_port, 32'(slave_port_q) < PORTS)

  // An event wins over a clear in the same cycle
  `SPS_ASSERT(a_ptp_regs_irq_set_wins, irq_event != '0
                                       |=> (irq_status_q & $past(irq_event))
                                           == $past(irq_event))
  `SPS_ASSERT(a_ptp_regs_irq, irq_o == $past(|(irq_status_q & irq_mask_q)))

  `SPS_COVER(c_ptp_regs_refused, reg_wr && refuse)
  `SPS_COVER(c_ptp_regs_irq_set_clear, (irq_event & irq_clear) != '0)
  `SPS_COVER(c_ptp_regs_pop_empty, record_read && !head_valid_i)

  // verilog_format: on

endmodule
