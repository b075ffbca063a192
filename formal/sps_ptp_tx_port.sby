[tasks]
pipe_prove: pipe prove
pipe_cover: pipe cover
port_prove: port kind
port_deep: port bmc

[options]
# PDR proves the pipeline properties for runs of any length, at a payload
# of three bits, which the beat movement does not depend on. The port
# harness proves by induction that every output bit of the full-width path,
# the one-step bytes included, holds while a beat waits, and checks it to a
# bound in the deep task, which runs outside CI.
timeout 600
port_deep: timeout 1800
vcd_sim on
prove: mode prove
cover: mode cover
cover: depth 16
kind: mode prove
kind: depth 4
bmc: mode bmc
bmc: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices
kind: smtbmc yices
bmc: smtbmc yices

[script]
pipe: read_slang -I rtl/common rtl/ptp/sps_ptp_tx_pipe.sv sps_ptp_tx_pipe_props.sv --top sps_ptp_tx_pipe_props
port: read_slang -I rtl/common rtl/ptp/sps_ptp_pkg.sv rtl/ptp/sps_ptp_stamp.sv rtl/ptp/sps_ptp_parse.sv rtl/ptp/sps_ptp_tx_pipe.sv rtl/ptp/sps_ptp_tx_port.sv sps_ptp_tx_port_props.sv --top sps_ptp_tx_port_props
pipe: prep -top sps_ptp_tx_pipe_props
port: prep -top sps_ptp_tx_port_props

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/ptp/sps_ptp_pkg.sv ../rtl/ptp/sps_ptp_pkg.sv
rtl/ptp/sps_ptp_stamp.sv ../rtl/ptp/sps_ptp_stamp.sv
rtl/ptp/sps_ptp_parse.sv ../rtl/ptp/sps_ptp_parse.sv
rtl/ptp/sps_ptp_tx_pipe.sv ../rtl/ptp/sps_ptp_tx_pipe.sv
rtl/ptp/sps_ptp_tx_port.sv ../rtl/ptp/sps_ptp_tx_port.sv
sps_ptp_tx_pipe_props.sv
sps_ptp_tx_port_props.sv
