[tasks]
bmc
prove
cover

[options]
# Every input is free, so commands carry any value, ns fields of 10^9 and
# more included. The bound of 16 cycles covers reset, a command in each of
# 12 cycles and the 4 cycles a set or step takes to reach the ToD. The prove
# task closes every property for runs of any length by induction over the
# invariants of the harness, at a depth of 3.
timeout 600
vcd_sim on
bmc: mode bmc
bmc: depth 16
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/common rtl/ptp/sps_ptp_pkg.sv rtl/ptp/sps_ptp_clock_tod.sv rtl/ptp/sps_ptp_perout.sv rtl/ptp/sps_ptp_events.sv rtl/ptp/sps_ptp_clock.sv sps_ptp_clock_props.sv --top sps_ptp_clock_props
prep -top sps_ptp_clock_props

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/ptp/sps_ptp_pkg.sv ../rtl/ptp/sps_ptp_pkg.sv
rtl/ptp/sps_ptp_clock_tod.sv ../rtl/ptp/sps_ptp_clock_tod.sv
rtl/ptp/sps_ptp_perout.sv ../rtl/ptp/sps_ptp_perout.sv
rtl/ptp/sps_ptp_events.sv ../rtl/ptp/sps_ptp_events.sv
rtl/ptp/sps_ptp_clock.sv ../rtl/ptp/sps_ptp_clock.sv
sps_ptp_clock_props.sv
