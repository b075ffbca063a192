+incdir+common
pkg/sps_pkg.sv
pkg/sps_reg_pkg.sv
pkg/sps_h3_pkg.sv
common/sps_rst_sync.sv
common/sps_ram_1r1w.sv
common/sps_ram_1rw.sv
common/sps_fifo.sv
top/sps_time_base.sv
top/sps_top.sv
