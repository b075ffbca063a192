[tasks]
fifo3_prove: fifo3 prove
fifo4_prove: fifo4 prove
ram_fifo4_prove: ram_fifo4 prove
ram_fifo8_deep: ram_fifo8 prove
fifo3_cover: fifo3 cover
ram_fifo8_cover: ram_fifo8 cover

[options]
# PDR proves the FIFO properties for runs of any length. The eight-entry RAM
# FIFO takes minutes, so it runs outside CI.
timeout 600
ram_fifo8_deep: timeout 2400
vcd_sim on
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
fifo3: read_slang -I rtl/common rtl/common/sps_fifo.sv sps_fifo_props.sv --top sps_fifo_props -G DEPTH=3
fifo4: read_slang -I rtl/common rtl/common/sps_fifo.sv sps_fifo_props.sv --top sps_fifo_props -G DEPTH=4
ram_fifo4: read_slang -I rtl/common rtl/common/sps_fifo.sv rtl/common/sps_ram_1r1w.sv rtl/ingress/sps_ram_fifo.sv sps_fifo_props.sv --top sps_fifo_props -G RAM_FIFO=1 -G DEPTH=4
ram_fifo8: read_slang -I rtl/common rtl/common/sps_fifo.sv rtl/common/sps_ram_1r1w.sv rtl/ingress/sps_ram_fifo.sv sps_fifo_props.sv --top sps_fifo_props -G RAM_FIFO=1 -G DEPTH=8
prep -top sps_fifo_props

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/common/sps_fifo.sv ../rtl/common/sps_fifo.sv
rtl/common/sps_ram_1r1w.sv ../rtl/common/sps_ram_1r1w.sv
rtl/ingress/sps_ram_fifo.sv ../rtl/ingress/sps_ram_fifo.sv
sps_fifo_props.sv
