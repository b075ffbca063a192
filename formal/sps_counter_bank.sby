[tasks]
bmc
bmc_deep
cover

[options]
# The bound covers reset, 4 cycles of initialization and 9 cycles of events,
# reads and clears, three times the depth of the forwarding pipeline. The deep
# task, outside CI, runs 12 such cycles.
timeout 600
vcd_sim on
bmc: mode bmc
bmc: depth 14
bmc_deep: mode bmc
bmc_deep: depth 17
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
bmc_deep: abc bmc3
cover: smtbmc yices

[script]
read_slang -I rtl/common rtl/pkg/sps_pkg.sv rtl/common/sps_ram_1r1w.sv rtl/regs/sps_counter_bank.sv sps_counter_bank_props.sv --top sps_counter_bank_props
prep -top sps_counter_bank_props

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/pkg/sps_pkg.sv ../rtl/pkg/sps_pkg.sv
rtl/common/sps_ram_1r1w.sv ../rtl/common/sps_ram_1r1w.sv
rtl/regs/sps_counter_bank.sv ../rtl/regs/sps_counter_bank.sv
sps_counter_bank_props.sv
