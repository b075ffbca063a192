[tasks]
records_prove: prove
records_cover: cover

[options]
# Three sources with two records each and a record queue of four. PDR
# proves the properties for runs of any length.
cover: mode cover
cover: depth 24
prove: mode prove
timeout 1800

[engines]
cover: smtbmc yices
prove: abc pdr

[script]
read_slang -I rtl/common rtl/ptp/sps_ptp_pkg.sv rtl/common/sps_fifo.sv rtl/common/sps_ram_1r1w.sv rtl/ptp/sps_ptp_records.sv sps_ptp_records_props.sv --top sps_ptp_records_props
prep -flatten -top sps_ptp_records_props
# Only the index and tag of each record are checked, so the other record
# bits are removed once the memories are flops
memory_map
opt -full

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/common/sps_fifo.sv ../rtl/common/sps_fifo.sv
rtl/common/sps_ram_1r1w.sv ../rtl/common/sps_ram_1r1w.sv
rtl/ptp/sps_ptp_pkg.sv ../rtl/ptp/sps_ptp_pkg.sv
rtl/ptp/sps_ptp_records.sv ../rtl/ptp/sps_ptp_records.sv
sps_ptp_records_props.sv
