+incdir+common
ptp/sps_ptp_pkg.sv
ptp/sps_ptp_reg_pkg.sv
common/sps_rst_sync.sv
common/sps_sync.sv
common/sps_ram_1r1w.sv
common/sps_fifo.sv
common/sps_axil_slave.sv
ptp/sps_ptp_clock_tod.sv
ptp/sps_ptp_perout.sv
ptp/sps_ptp_events.sv
ptp/sps_ptp_clock.sv
ptp/sps_ptp_parse.sv
ptp/sps_ptp_stamp.sv
ptp/sps_ptp_tx_pipe.sv
ptp/sps_ptp_rx_port.sv
ptp/sps_ptp_tx_port.sv
ptp/sps_ptp_records.sv
ptp/sps_ptp_match.sv
ptp/sps_ptp_servo_mul.sv
ptp/sps_ptp_servo_pi.sv
ptp/sps_ptp_servo_step.sv
ptp/sps_ptp_servo_control.sv
ptp/sps_ptp_servo_offset.sv
ptp/sps_ptp_servo.sv
ptp/sps_ptp_regs_pkg.sv
ptp/sps_ptp_counters.sv
ptp/sps_ptp_regs_events.sv
ptp/sps_ptp_regs_refuse.sv
ptp/sps_ptp_regs.sv
ptp/sps_ptp_top.sv
