// =============================================================================
// sps_ptp_regs_pkg.sv : PTP register names, decode and record words
// =============================================================================

package sps_ptp_regs_pkg;

  import sps_ptp_pkg::*;
  import sps_ptp_reg_pkg::*;

  localparam int unsigned COUNTER_INDEX_W = 5;

  // ===========================================================================
  // Register names
  // ===========================================================================

  typedef enum logic [6:0] {
    NAME_NONE,
    NAME_ID,
    NAME_VERSION,
    NAME_CONFIG,
    NAME_IRQ_STATUS,
    NAME_IRQ_MASK,
    NAME_CLOCK_CMD,
    NAME_CLOCK_SEC_HI,
    NAME_CLOCK_SEC_LO,
    NAME_CLOCK_NS,
    NAME_CLOCK_FRAC,
    NAME_NOMINAL_INC_HI,
    NAME_NOMINAL_INC_LO,
    NAME_FREQ,
    NAME_FREQ_MAX,
    NAME_EPOCH,
    NAME_SNAP_SEC_HI,
    NAME_SNAP_SEC_LO,
    NAME_SNAP_NS,
    NAME_SNAP_FRAC,
    NAME_SNAP_SYS_HI,
    NAME_SNAP_SYS_MID,
    NAME_SNAP_SYS_FRAC,
    NAME_PPS_WIDTH,
    NAME_PEROUT_CTRL,
    NAME_PEROUT_SEC_HI,
    NAME_PEROUT_SEC_LO,
    NAME_PEROUT_NS,
    NAME_PEROUT_PERIOD_NS,
    NAME_PEROUT_PERIOD_FRAC,
    NAME_PEROUT_WIDTH,
    NAME_EXT_CTRL,
    NAME_EXT_CORR_LO,
    NAME_EXT_CORR_HI,
    NAME_PORT_CTRL,
    NAME_PORT_RX_CORR_LO,
    NAME_PORT_RX_CORR_HI,
    NAME_PORT_TX_CORR_LO,
    NAME_PORT_TX_CORR_HI,
    NAME_SERVO_CTRL,
    NAME_SLAVE_PORT,
    NAME_DOMAIN,
    NAME_PARENT_ID_HI,
    NAME_PARENT_ID_LO,
    NAME_PARENT_PORT,
    NAME_OWN_ID_HI,
    NAME_OWN_ID_LO,
    NAME_OWN_PORT,
    NAME_SERVO_KP,
    NAME_SERVO_KI,
    NAME_SERVO_SHIFT,
    NAME_STEP_THRESHOLD,
    NAME_LOCK_THRESHOLD,
    NAME_UNLOCK_THRESHOLD,
    NAME_OUTLIER_THRESHOLD,
    NAME_LOCK_COUNT,
    NAME_HOLDOVER_TIMEOUT,
    NAME_INITIAL_DELAY,
    NAME_SERVO_STATUS,
    NAME_SERVO_OFFSET_HI,
    NAME_SERVO_OFFSET_LO,
    NAME_SERVO_DELAY_HI,
    NAME_SERVO_DELAY_LO,
    NAME_SERVO_FREQ,
    NAME_SERVO_INTEGRAL,
    NAME_RECORD_WORD,
    NAME_RECORD_STATUS,
    NAME_PORT_COUNTER,
    NAME_CORE_COUNTER
  } reg_name_e;

  // ===========================================================================
  // Decode
  // ===========================================================================

  // A register, with its port, external input or record word in unit
  typedef struct packed {
    reg_name_e                  name;
    logic [PORT_W-1:0]          unit;
    logic [COUNTER_INDEX_W-1:0] index;
  } reg_sel_t;

  function automatic reg_name_e fixed_name(input logic [15:0] address);
    unique case (address)
      PREG_ID:                 return NAME_ID;
      PREG_VERSION:            return NAME_VERSION;
      PREG_CONFIG:             return NAME_CONFIG;
      PREG_IRQ_STATUS:         return NAME_IRQ_STATUS;
      PREG_IRQ_MASK:           return NAME_IRQ_MASK;
      PREG_CLOCK_CMD:          return NAME_CLOCK_CMD;
      PREG_CLOCK_SEC_HI:       return NAME_CLOCK_SEC_HI;
      PREG_CLOCK_SEC_LO:       return NAME_CLOCK_SEC_LO;
      PREG_CLOCK_NS:           return NAME_CLOCK_NS;
      PREG_CLOCK_FRAC:         return NAME_CLOCK_FRAC;
      PREG_NOMINAL_INC_HI:     return NAME_NOMINAL_INC_HI;
      PREG_NOMINAL_INC_LO:     return NAME_NOMINAL_INC_LO;
      PREG_FREQ:               return NAME_FREQ;
      PREG_FREQ_MAX:           return NAME_FREQ_MAX;
      PREG_EPOCH:              return NAME_EPOCH;
      PREG_SNAP_SEC_HI:        return NAME_SNAP_SEC_HI;
      PREG_SNAP_SEC_LO:        return NAME_SNAP_SEC_LO;
      PREG_SNAP_NS:            return NAME_SNAP_NS;
      PREG_SNAP_FRAC:          return NAME_SNAP_FRAC;
      PREG_SNAP_SYS_HI:        return NAME_SNAP_SYS_HI;
      PREG_SNAP_SYS_MID:       return NAME_SNAP_SYS_MID;
      PREG_SNAP_SYS_FRAC:      return NAME_SNAP_SYS_FRAC;
      PREG_PPS_WIDTH:          return NAME_PPS_WIDTH;
      PREG_PEROUT_CTRL:        return NAME_PEROUT_CTRL;
      PREG_PEROUT_SEC_HI:      return NAME_PEROUT_SEC_HI;
      PREG_PEROUT_SEC_LO:      return NAME_PEROUT_SEC_LO;
      PREG_PEROUT_NS:          return NAME_PEROUT_NS;
      PREG_PEROUT_PERIOD_NS:   return NAME_PEROUT_PERIOD_NS;
      PREG_PEROUT_PERIOD_FRAC: return NAME_PEROUT_PERIOD_FRAC;
      PREG_PEROUT_WIDTH:       return NAME_PEROUT_WIDTH;
      PREG_EXT_CTRL:           return NAME_EXT_CTRL;
      PREG_EXT_CORR0_LO:       return NAME_EXT_CORR_LO;
      PREG_EXT_CORR0_HI:       return NAME_EXT_CORR_HI;
      PREG_EXT_CORR1_LO:       return NAME_EXT_CORR_LO;
      PREG_EXT_CORR1_HI:       return NAME_EXT_CORR_HI;
      PREG_SERVO_CTRL:         return NAME_SERVO_CTRL;
      PREG_SLAVE_PORT:         return NAME_SLAVE_PORT;
      PREG_DOMAIN:             return NAME_DOMAIN;
      PREG_PARENT_ID_HI:       return NAME_PARENT_ID_HI;
      PREG_PARENT_ID_LO:       return NAME_PARENT_ID_LO;
      PREG_PARENT_PORT:        return NAME_PARENT_PORT;
      PREG_OWN_ID_HI:          return NAME_OWN_ID_HI;
      PREG_OWN_ID_LO:          return NAME_OWN_ID_LO;
      PREG_OWN_PORT:           return NAME_OWN_PORT;
      PREG_SERVO_KP:           return NAME_SERVO_KP;
      PREG_SERVO_KI:           return NAME_SERVO_KI;
      PREG_SERVO_SHIFT:        return NAME_SERVO_SHIFT;
      PREG_STEP_THRESHOLD:     return NAME_STEP_THRESHOLD;
      PREG_LOCK_THRESHOLD:     return NAME_LOCK_THRESHOLD;
      PREG_UNLOCK_THRESHOLD:   return NAME_UNLOCK_THRESHOLD;
      PREG_OUTLIER_THRESHOLD:  return NAME_OUTLIER_THRESHOLD;
      PREG_LOCK_COUNT:         return NAME_LOCK_COUNT;
      PREG_HOLDOVER_TIMEOUT:   return NAME_HOLDOVER_TIMEOUT;
      PREG_INITIAL_DELAY:      return NAME_INITIAL_DELAY;
      PREG_SERVO_STATUS:       return NAME_SERVO_STATUS;
      PREG_SERVO_OFFSET_HI:    return NAME_SERVO_OFFSET_HI;
      PREG_SERVO_OFFSET_LO:    return NAME_SERVO_OFFSET_LO;
      PREG_SERVO_DELAY_HI:     return NAME_SERVO_DELAY_HI;
      PREG_SERVO_DELAY_LO:     return NAME_SERVO_DELAY_LO;
      PREG_SERVO_FREQ:         return NAME_SERVO_FREQ;
      PREG_SERVO_INTEGRAL:     return NAME_SERVO_INTEGRAL;
      PREG_RECORD_STATUS:      return NAME_RECORD_STATUS;
      default:                 return NAME_NONE;
    endcase
  endfunction

  function automatic reg_name_e port_name(input logic [4:0] offset);
    unique case (offset)
      PREG_PORT_CTRL[4:0]:       return NAME_PORT_CTRL;
      PREG_PORT_RX_CORR_LO[4:0]: return NAME_PORT_RX_CORR_LO;
      PREG_PORT_RX_CORR_HI[4:0]: return NAME_PORT_RX_CORR_HI;
      PREG_PORT_TX_CORR_LO[4:0]: return NAME_PORT_TX_CORR_LO;
      PREG_PORT_TX_CORR_HI[4:0]: return NAME_PORT_TX_CORR_HI;
      default:                   return NAME_NONE;
    endcase
  endfunction

  // Port registers 0x20 apart from 0x100, record words from 0x300, port
  // counters 0x40 apart from 0x400 and core counters from 0x600
  function automatic reg_sel_t decode(input logic [AXIL_ADDR_W-1:2] word,
                                      input int unsigned           ports);
    logic [15:0] address;
    reg_sel_t    sel;
    address   = {word, 2'b00};
    sel.name  = fixed_name(address);
    sel.unit  = '0;
    sel.index = address[6:2];
    if (address == PREG_EXT_CORR1_LO || address == PREG_EXT_CORR1_HI) begin
      sel.unit = PORT_W'(1);
    end
    if (address[15:8] == PREG_PORT_BASE[15:8]) begin
      sel.unit = address[7:5];
      sel.name = (32'(address[7:5]) < ports) ? port_name(address[4:0]) : NAME_NONE;
    end else if (address[15:5] == PREG_RECORD_WORD0[15:5]) begin
      sel.unit = address[4:2];
      sel.name = NAME_RECORD_WORD;
    end else if (address[15:9] == PREG_COUNTER_BASE[15:9]) begin
      sel.unit  = address[8:6];
      sel.index = {1'b0, address[5:2]};
      if (32'(address[8:6]) < ports && 32'(address[5:2]) < PORT_COUNTERS) begin
        sel.name = NAME_PORT_COUNTER;
      end
    end else if (address[15:7] == PREG_CORE_COUNTER_BASE[15:7]) begin
      if (32'(address[6:2]) < CORE_COUNTERS) begin
        sel.name = NAME_CORE_COUNTER;
      end
    end
    return sel;
  endfunction

  // ===========================================================================
  // Record words
  // ===========================================================================

  function automatic logic [31:0] record_word(input logic        valid,
                                              input ptp_record_t record,
                                              input logic [2:0]  word);
    unique case (word)
      3'd0: begin
        return (32'(valid) << RECORD_VALID)
             | (32'(record.source) << RECORD_SOURCE_LSB)
             | (32'(record.index) << RECORD_INDEX_LSB)
             | (32'(record.domain) << RECORD_DOMAIN_LSB)
             | (32'(record.msg_type) << RECORD_MSG_TYPE_LSB);
      end
      3'd1:    return {record.source_port[15:0], record.seq_id};
      3'd2:    return record.source_port[79:48];
      3'd3:    return record.source_port[47:16];
      3'd4:    return 32'(record.stamp.sec[47:32]);
      3'd5:    return record.stamp.sec[31:0];
      3'd6:    return 32'(record.stamp.ns);
      default: return 32'(record.stamp.frac);
    endcase
  endfunction

endpackage
