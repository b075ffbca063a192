// =============================================================================
// sps_ptp_regs_refuse.sv : refused register writes and commands
// =============================================================================

module sps_ptp_regs_refuse
  import sps_ptp_pkg::*;
  import sps_ptp_reg_pkg::*;
  import sps_ptp_regs_pkg::*;
#(
  parameter int unsigned PORTS = 4
) (
  // Write
  input  reg_name_e                     name_i,
  input  logic                          lane0_i,
  input  ptp_clock_cmd_e                clock_code_i,
  input  logic                          perout_arm_i,
  input  logic                          perout_disarm_i,
  input  logic [FREQ_MAX_W-1:0]         freq_max_i,
  input  logic [PORT_W-1:0]             slave_port_i,

  // Registers the commands act on
  input  logic [NS_W-1:0]               clock_ns_i,
  input  logic                          servo_enable_i,
  input  ptp_perout_cfg_t               perout_stage_i,

  output logic                          refuse_o
);

  // ===========================================================================
  // Periodic output
  // ===========================================================================

  logic perout_valid;

  // A zero NUM needs no DEN, and a zero period is refused
  assign perout_valid = (perout_stage_i.period_num == '0
                         || perout_stage_i.period_num < perout_stage_i.period_den)
                     && (perout_stage_i.period_ns != '0 || perout_stage_i.period_num != '0)
                     && perout_stage_i.start_ns < NS_PER_SEC;

  // ===========================================================================
  // Refusals
  // ===========================================================================

  always_comb begin
    refuse_o = 1'b0;
    unique case (name_i)
      NAME_CLOCK_CMD: begin
        if (lane0_i) begin
          unique case (clock_code_i)
            CLOCK_CMD_SET,
            CLOCK_CMD_STEP:     refuse_o = (clock_ns_i >= NS_PER_SEC);
            CLOCK_CMD_FREQ:     refuse_o = servo_enable_i;
            CLOCK_CMD_SNAPSHOT: refuse_o = 1'b0;
          endcase
        end
      end
      NAME_FREQ_MAX:    refuse_o = (freq_max_i > FREQ_MAX_LIMIT);
      NAME_PEROUT_CTRL: refuse_o = perout_arm_i && (perout_disarm_i || !perout_valid);
      NAME_SLAVE_PORT:  refuse_o = (32'(slave_port_i) >= PORTS);
      default:          refuse_o = 1'b0;
    endcase
  end

  logic unused_stage;

  assign unused_stage = ^{perout_stage_i.start_sec, perout_stage_i.width};

endmodule
