[tasks]
bmc
prove
cover

[options]
# Every input is free. The bound of 20 cycles covers reset, a Sync, its
# Follow_Up and a Delay_Req with its response in any order and spacing within
# 10 cycles, and the 9 cycles the last of them takes to its sample. The prove
# task closes the properties for runs of any length by induction over the
# invariants of the harness, at a depth of 12.
timeout 1200
vcd_sim on
bmc: mode bmc
bmc: depth 20
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/common rtl/ptp/sps_ptp_pkg.sv rtl/ptp/sps_ptp_match.sv sps_ptp_match_props.sv --top sps_ptp_match_props
prep -top sps_ptp_match_props

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/ptp/sps_ptp_pkg.sv ../rtl/ptp/sps_ptp_pkg.sv
rtl/ptp/sps_ptp_match.sv ../rtl/ptp/sps_ptp_match.sv
sps_ptp_match_props.sv
