[tasks]
written_bmc: written bmc
error_bmc: error bmc
axi_bmc: axi bmc
space_bmc: space bmc
credit_bmc: credit bmc
credit_deep: credit bmc
cover

[options]
# A one-beat write needs 7 cycles from its decision to its WRITTEN, so the
# bounds hold several overlapping decisions, writes and responses. The deep
# task runs outside CI.
timeout 600
vcd_sim on
bmc: mode bmc
written: depth 10
error: depth 10
axi: depth 11
space: depth 10
credit_bmc: depth 14
credit_deep: depth 20
cover: mode cover
cover: depth 12

[engines]
written: smtbmc yices
error: smtbmc yices
space: smtbmc yices
axi: abc bmc3
credit: abc bmc3
cover: smtbmc yices

[script]
read_slang -I rtl/common rtl/pkg/sps_pkg.sv rtl/common/sps_ram_1r1w.sv rtl/common/sps_fifo.sv rtl/ingress/sps_ram_fifo.sv rtl/ingress/sps_buffer_writer.sv sps_buffer_writer_props.sv --top sps_buffer_writer_props
prep -top sps_buffer_writer_props
# Each proof task keeps one group of assertions, so the solver sees only its cone
written: delete c:a_bw_* c:a_bw_written_* c:a_bw_written_error %d %d
error: delete c:a_bw_* c:a_bw_written_error %d
axi: delete c:a_bw_* c:a_bw_aw_* c:a_bw_w_* %u %d
space: delete c:a_bw_* c:a_bw_space_* %d
credit: delete c:a_bw_* c:a_bw_credit c:a_bw_queue_room %u %d

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/pkg/sps_pkg.sv ../rtl/pkg/sps_pkg.sv
rtl/common/sps_ram_1r1w.sv ../rtl/common/sps_ram_1r1w.sv
rtl/common/sps_fifo.sv ../rtl/common/sps_fifo.sv
rtl/ingress/sps_ram_fifo.sv ../rtl/ingress/sps_ram_fifo.sv
rtl/ingress/sps_buffer_writer.sv ../rtl/ingress/sps_buffer_writer.sv
sps_buffer_writer_props.sv
