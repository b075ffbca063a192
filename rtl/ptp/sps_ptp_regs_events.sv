// =============================================================================
// sps_ptp_regs_events.sv : counted and interrupt event pulses
// =============================================================================

module sps_ptp_regs_events
  import sps_ptp_pkg::*;
  import sps_ptp_reg_pkg::*;
#(
  parameter  int unsigned PORTS   = 4,
  localparam int unsigned SOURCES = 2 * PORTS + EXT_INPUTS
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Event pulses
  input  logic [PORTS-1:0]                    rx_event_i,
  input  logic [PORTS-1:0]                    rx_general_i,
  input  ptp_rx_ignore_t [PORTS-1:0]          rx_ignore_i,
  input  logic [PORTS-1:0]                    tx_event_i,
  input  logic [PORTS-1:0]                    tx_one_step_i,
  input  logic [PORTS-1:0]                    tx_one_step_ethernet_i,
  input  logic [PORTS-1:0]                    tx_reset_drop_i,
  input  ptp_match_events_t                   match_events_i,
  input  ptp_servo_events_t                   servo_events_i,
  input  ptp_clock_events_t                   clock_events_i,
  input  logic [EXT_INPUTS-1:0]               ext_event_i,
  input  logic [SOURCES-1:0]                  record_drop_i,
  input  logic                                head_valid_i,
  input  logic                                sw_step_i,

  // Counter and status bits, one cycle later
  output logic [PORTS-1:0][PORT_COUNTERS-1:0] port_event_o,
  output logic [CORE_COUNTERS-1:0][1:0]       core_event_o,
  output logic [IRQ_BITS-1:0]                 irq_event_o
);

  // ===========================================================================
  // Counted events
  // ===========================================================================

  logic [PORTS-1:0][PORT_COUNTERS-1:0] port_event;
  logic [CORE_COUNTERS-1:0][1:0]       core_event;

  always_comb begin
    port_event = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_event[port][PCNT_RX_EVENT]         = rx_event_i[port];
      port_event[port][PCNT_RX_GENERAL]       = rx_general_i[port];
      port_event[port][PCNT_RX_IGN_MAC_ERROR] = rx_ignore_i[port].mac_error;
      port_event[port][PCNT_RX_IGN_SHORT]     = rx_ignore_i[port].short_frame;
      port_event[port][PCNT_RX_IGN_HEADER]    = rx_ignore_i[port].bad_header;
      port_event[port][PCNT_RX_IGN_VERSION]   = rx_ignore_i[port].bad_version;
      port_event[port][PCNT_RX_IGN_TRANSPORT] = rx_ignore_i[port].transport_off;
      port_event[port][PCNT_TX_EVENT]         = tx_event_i[port];
      port_event[port][PCNT_TX_ONE_STEP]      = tx_one_step_i[port];
      port_event[port][PCNT_TX_ONE_STEP_ETH]  = tx_one_step_ethernet_i[port];
      port_event[port][PCNT_TX_RESET_DROP]    = tx_reset_drop_i[port];
      port_event[port][PCNT_RX_RECORD_DROP]   = record_drop_i[port];
      port_event[port][PCNT_TX_RECORD_DROP]   = record_drop_i[PORTS+port];
    end

    core_event                            = '0;
    core_event[CCNT_EXT0_RECORD_DROP]     = {1'b0, record_drop_i[2*PORTS]};
    core_event[CCNT_EXT1_RECORD_DROP]     = {1'b0, record_drop_i[2*PORTS+1]};
    core_event[CCNT_SYNC_REPLACED]        = {1'b0, match_events_i.sync_replaced};
    core_event[CCNT_FOLLOW_UP_UNMATCHED]  = {1'b0, match_events_i.follow_up_unmatched};
    core_event[CCNT_DELAY_RESP_UNMATCHED] = {1'b0, match_events_i.delay_resp_unmatched};
    core_event[CCNT_DELAY_RESP_NO_SYNC]   = {1'b0, match_events_i.delay_resp_no_sync};
    core_event[CCNT_STALE_EPOCH]          = match_events_i.stale_epoch;
    core_event[CCNT_SYNC_SAMPLES]         = {1'b0, match_events_i.sync_sample};
    core_event[CCNT_DELAY_SAMPLES]        = {1'b0, match_events_i.delay_sample};
    core_event[CCNT_SERVO_SAMPLES]        = {1'b0, servo_events_i.sample_taken};
    core_event[CCNT_SAMPLE_REPLACED]      = {1'b0, servo_events_i.sample_replaced};
    core_event[CCNT_DELAY_OUTLIER]        = {1'b0, servo_events_i.delay_outlier};
    core_event[CCNT_DELAY_NEGATIVE]       = {1'b0, servo_events_i.delay_negative};
    core_event[CCNT_FAR_SAMPLES]          = {1'b0, servo_events_i.far_sample};
    core_event[CCNT_SERVO_STEPS]          = {1'b0, servo_events_i.step};
    core_event[CCNT_RESULT_STALE]         = {1'b0, clock_events_i.servo_result_stale};
    core_event[CCNT_STEP_OVERRIDDEN]      = {1'b0, clock_events_i.servo_step_overridden};
    core_event[CCNT_SW_STEPS]             = {1'b0, sw_step_i};
    core_event[CCNT_SAMPLE_STALE]         = {1'b0, servo_events_i.sample_stale};
    core_event[CCNT_BAD_ORIGIN]           = {1'b0, match_events_i.bad_origin};
  end

  // ===========================================================================
  // Interrupt events
  // ===========================================================================

  logic [IRQ_BITS-1:0] irq_event;

  always_comb begin
    irq_event                      = '0;
    irq_event[IRQ_SERVO_STATE]     = servo_events_i.state_change;
    irq_event[IRQ_SERVO_STEP]      = servo_events_i.step;
    irq_event[IRQ_SERVO_UNLOCK]    = servo_events_i.unlock;
    irq_event[IRQ_RECORD_DROP]     = record_drop_i != '0;
    irq_event[IRQ_RECORD_READY]    = head_valid_i;
    irq_event[IRQ_PEROUT_FIRED]    = clock_events_i.perout_fired;
    irq_event[IRQ_PEROUT_DISARMED] = clock_events_i.perout_disarmed;
    irq_event[IRQ_EXT_EVENT]       = ext_event_i != '0;
  end

  // ===========================================================================
  // Event register
  // ===========================================================================

  logic [PORTS-1:0][PORT_COUNTERS-1:0] port_event_q;
  logic [CORE_COUNTERS-1:0][1:0]       core_event_q;
  logic [IRQ_BITS-1:0]                 irq_event_q;

  // Events are counted one cycle after their pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_event_q <= '0;
      core_event_q <= '0;
      irq_event_q  <= '0;
    end else begin
      port_event_q <= port_event;
      core_event_q <= core_event;
      irq_event_q  <= irq_event;
    end
  end

  assign port_event_o = port_event_q;
  assign core_event_o = core_event_q;
  assign irq_event_o  = irq_event_q;

  logic unused_inputs;

  assign unused_inputs = clock_events_i.servo_step_applied;

endmodule
