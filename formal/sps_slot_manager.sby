[tasks]
shared_bmc: shared bmc
apart_bmc: apart bmc
shared_deep: shared deep
apart_deep: apart deep
shared_cover: shared cover

[options]
# The bound covers 4 cycles of initialization and 11 operations, whose
# results and counts show 4 and 6 cycles later. The deep tasks, outside CI,
# run 15 operations.
timeout 600
vcd_sim on
bmc: mode bmc
bmc: depth 16
deep: mode bmc
deep: depth 20
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
shared: read_slang -I rtl/common rtl/pkg/sps_pkg.sv rtl/merge/sps_merge_pkg.sv rtl/common/sps_ram_1r1w.sv rtl/merge/sps_slot_manager.sv sps_slot_manager_props.sv --top sps_slot_manager_props
apart: read_slang -I rtl/common rtl/pkg/sps_pkg.sv rtl/merge/sps_merge_pkg.sv rtl/common/sps_ram_1r1w.sv rtl/merge/sps_slot_manager.sv sps_slot_manager_props.sv --top sps_slot_manager_props -G FLOW0=511 -G FLOW1=0 -G BASE0=16376 -G BASE1=100 -G LOG0=3 -G LOG1=2
prep -top sps_slot_manager_props

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/pkg/sps_pkg.sv ../rtl/pkg/sps_pkg.sv
rtl/merge/sps_merge_pkg.sv ../rtl/merge/sps_merge_pkg.sv
rtl/common/sps_ram_1r1w.sv ../rtl/common/sps_ram_1r1w.sv
rtl/merge/sps_slot_manager.sv ../rtl/merge/sps_slot_manager.sv
sps_slot_manager_props.sv
