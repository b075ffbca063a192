[tasks]
group_bmc: group bmc
spread_bmc: spread bmc
branches_bmc: branches bmc
group_deep: group deep
spread_deep: spread deep
branches_deep: branches deep
group_cover: group cover
branches_cover: branches cover

[options]
# Initialization takes LEAVES/8 cycles and an update shows 9 cycles after it
# is taken. The bounds leave room for one or two pops and the updates racing
# them, and those of the deep tasks, which run outside CI, for two or three.
timeout 600
vcd_sim on
bmc: mode bmc
group_bmc: depth 22
spread_bmc: depth 22
branches_bmc: depth 26
deep: mode bmc
group_deep: depth 26
spread_deep: depth 30
branches_deep: depth 36
cover: mode cover
group_cover: depth 28
branches_cover: depth 32

[engines]
smtbmc bitwuzla

[script]
group: read_slang -I rtl/common rtl/common/sps_ram_1r1w.sv rtl/shaper/sps_pqueue.sv sps_pqueue_ref.sv sps_pqueue_props.sv --top sps_pqueue_props -G LEAVES=64 -G PLACEMENT=0
spread: read_slang -I rtl/common rtl/common/sps_ram_1r1w.sv rtl/shaper/sps_pqueue.sv sps_pqueue_ref.sv sps_pqueue_props.sv --top sps_pqueue_props -G LEAVES=64 -G PLACEMENT=1
branches: read_slang -I rtl/common rtl/common/sps_ram_1r1w.sv rtl/shaper/sps_pqueue.sv sps_pqueue_ref.sv sps_pqueue_props.sv --top sps_pqueue_props -G LEAVES=128 -G PLACEMENT=2
prep -top sps_pqueue_props
# Only the 128-leaf queue has a second branch
group_cover: delete c:c_pq_other_branch
branches_cover: delete c:c_pq_* c:c_pq_other_branch %d

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/common/sps_ram_1r1w.sv ../rtl/common/sps_ram_1r1w.sv
rtl/shaper/sps_pqueue.sv ../rtl/shaper/sps_pqueue.sv
sps_pqueue_ref.sv
sps_pqueue_props.sv
