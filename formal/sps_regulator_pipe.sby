[tasks]
tdt_prove: flows2 prove
tdt4_prove: flows4 prove
tdt_cover: flows2 cover

[options]
# Eight steps of induction cover the five stages from an event's issue to
# its test, with the bypass of a write in the cycle of a read. The pipeline
# is the same at every size and only its memories grow, so the proof runs at
# 2 and 4 flows.
timeout 600
vcd_sim on
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
flows2: read_slang -I rtl/common rtl/pkg/sps_pkg.sv rtl/shaper/sps_shaper_pkg.sv rtl/common/sps_ram_1r1w.sv rtl/shaper/sps_regulator_pipe.sv sps_regulator_pipe_props.sv --top sps_regulator_pipe_props -G FLOWS=2
flows4: read_slang -I rtl/common rtl/pkg/sps_pkg.sv rtl/shaper/sps_shaper_pkg.sv rtl/common/sps_ram_1r1w.sv rtl/shaper/sps_regulator_pipe.sv sps_regulator_pipe_props.sv --top sps_regulator_pipe_props -G FLOWS=4
prep -top sps_regulator_pipe_props

[files]
rtl/common/sps_assert.svh ../rtl/common/sps_assert.svh
rtl/pkg/sps_pkg.sv ../rtl/pkg/sps_pkg.sv
rtl/shaper/sps_shaper_pkg.sv ../rtl/shaper/sps_shaper_pkg.sv
rtl/common/sps_ram_1r1w.sv ../rtl/common/sps_ram_1r1w.sv
rtl/shaper/sps_regulator_pipe.sv ../rtl/shaper/sps_regulator_pipe.sv
sps_regulator_pipe_props.sv
