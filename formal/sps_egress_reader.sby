[tasks]
count_prove: count prove
order_bmc: order bmc
order_deep: order deep
cover

[options]
# Ten steps of induction cover the few cycles from a read burst's last beat
# to the pop of its track entry. The order is checked to a bound that holds
# two departures with their bursts and FREEs, and three in the deep task,
# which runs outside CI.
timeout 600
order_deep: timeout 1800
vcd_sim on
prove: mode prove
prove: depth 10
bmc: mode bmc
bmc: depth 14
deep: mode bmc
deep: depth 18
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
bmc: smtbmc yices
deep: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I rtl/common rtl/pkg/sps_pkg.sv rtl/egress/sps_egress_pkg.sv rtl/common/sps_fifo.sv rtl/common/sps_ram_1r1w.sv rtl/egress/sps_egress_queue.sv rtl/egress/sps_egress_reader.sv sps_egress_reader_props.sv --top sps_egress_reader_props
prep -top sps_egress_reader_props
# Each proof task keeps one group of assertions, so the solver sees only its cone
count: delete c:a_er_* c:a_er_*_count c:a_er_reads_* c:a_er_step_* %u %u %d
order: delete c:a_er_* c:a_er_*_order c:a_er_free_after_burst %u %d

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/pkg/sps_pkg.sv ../rtl/pkg/sps_pkg.sv
rtl/egress/sps_egress_pkg.sv ../rtl/egress/sps_egress_pkg.sv
rtl/common/sps_fifo.sv ../rtl/common/sps_fifo.sv
rtl/common/sps_ram_1r1w.sv ../rtl/common/sps_ram_1r1w.sv
rtl/egress/sps_egress_queue.sv ../rtl/egress/sps_egress_queue.sv
rtl/egress/sps_egress_reader.sv ../rtl/egress/sps_egress_reader.sv
sps_egress_reader_props.sv
