[tasks]
bmc
prove
cover

[options]
# Every input is free, and the clock model moves the epoch at most once a
# cycle, as the clock does. The bound of 24 cycles covers reset, a take, the
# 11 cycles to the last result of that sample and a second take. The prove
# task closes the properties for runs of any length by induction over the
# invariants of the harness, at a depth of 4.
timeout 1800
vcd_sim on
bmc: mode bmc
bmc: depth 24
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/common rtl/ptp/sps_ptp_pkg.sv rtl/ptp/sps_ptp_servo_mul.sv rtl/ptp/sps_ptp_servo_pi.sv rtl/ptp/sps_ptp_servo_step.sv rtl/ptp/sps_ptp_servo_control.sv rtl/ptp/sps_ptp_servo_offset.sv rtl/ptp/sps_ptp_servo.sv sps_ptp_servo_props.sv --top sps_ptp_servo_props
prep -top sps_ptp_servo_props

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/ptp/sps_ptp_pkg.sv ../rtl/ptp/sps_ptp_pkg.sv
rtl/ptp/sps_ptp_servo_mul.sv ../rtl/ptp/sps_ptp_servo_mul.sv
rtl/ptp/sps_ptp_servo_pi.sv ../rtl/ptp/sps_ptp_servo_pi.sv
rtl/ptp/sps_ptp_servo_step.sv ../rtl/ptp/sps_ptp_servo_step.sv
rtl/ptp/sps_ptp_servo_control.sv ../rtl/ptp/sps_ptp_servo_control.sv
rtl/ptp/sps_ptp_servo_offset.sv ../rtl/ptp/sps_ptp_servo_offset.sv
rtl/ptp/sps_ptp_servo.sv ../rtl/ptp/sps_ptp_servo.sv
sps_ptp_servo_props.sv
