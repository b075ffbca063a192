+incdir+common
pkg/sps_pkg.sv
pkg/sps_reg_pkg.sv
pkg/sps_h3_pkg.sv
regs/sps_regs_pkg.sv
merge/sps_merge_pkg.sv
playout/sps_playout_pkg.sv
egress/sps_egress_pkg.sv
shaper/sps_shaper_pkg.sv
common/sps_rst_sync.sv
common/sps_ram_1r1w.sv
common/sps_ram_1rw.sv
common/sps_fifo.sv
ingress/sps_ram_fifo.sv
top/sps_time_base.sv
ingress/sps_rx_parser.sv
ingress/sps_flow_lookup.sv
ingress/sps_buffer_writer.sv
merge/sps_merge_rules.sv
merge/sps_merge_state.sv
merge/sps_merge_order.sv
merge/sps_slot_manager.sv
merge/sps_merge.sv
shaper/sps_pqueue.sv
shaper/sps_shaper_mul.sv
shaper/sps_shaper_release.sv
shaper/sps_regulator_issue.sv
shaper/sps_regulator_pipe.sv
shaper/sps_regulator_timer.sv
shaper/sps_regulator.sv
shaper/sps_scheduler_bypass.sv
shaper/sps_scheduler.sv
shaper/sps_shaper.sv
playout/sps_time_map.sv
playout/sps_present_plane.sv
playout/sps_play_pick.sv
playout/sps_play_arbiter.sv
playout/sps_play_timer.sv
playout/sps_play_flush.sv
playout/sps_play_issue.sv
playout/sps_play_search.sv
playout/sps_play_output.sv
playout/sps_playout.sv
egress/sps_egress_queue.sv
egress/sps_egress_reader.sv
egress/sps_egress_editor.sv
egress/sps_egress_buffer.sv
egress/sps_egress_launch.sv
egress/sps_egress.sv
common/sps_axil_slave.sv
regs/sps_regs.sv
regs/sps_counter_bank.sv
regs/sps_stats.sv
top/sps_top.sv
