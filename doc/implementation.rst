=================================
Basilicata-SPS implementation
=================================

1 Flow
======

The block is synthesized whole for ASAP7 at the slow corner with a 480 MHz
clock (``make synth``). At about 530,000 cells it is above the 40,000 at which
a block is laid out whole, so the layout takes each unit alone from the same
configuration (pnr/config.mk) and the same constraints (syn/sps_top.sdc),
at the WC and BC corners (``make pnr PNR_UNITS=<unit>``). Each routed netlist
is then compared with its RTL by the equivalence checker
(``make equiv-unit/<unit>``, run by ``make signoff``). The tools that run each
step are named in tools/README.rst.

Memories above 4,096 bits are the platform's register-file and SRAM macros.
They are placed by pnr/macros.tcl in mirrored columns from the left core
edge, with channels of at least 6 um and every pin edge 32 nm past a vertical
routing track. Columns whose pin edges fell 8 nm past a track left about 2,000
router violations at the macro pins. The port delays of the constraints are
moved by pnr/ports.tcl from the virtual clock to the clock pin of one
register of the unit, so that each corner times its ports against its own
clock tree.

2 Sign-off
==========

A unit is signed off when every net is routed, the router reports no
violation, and neither corner has negative setup or hold slack. The units
signed off are listed below with their slack in ps, measured by
``make pnr`` and ``make signoff``. Every routed netlist listed is equal to
its RTL.

=================== ========= ======== ======== ============== ==============
Unit                Parameter Cells    Area um2 WC setup/hold  BC setup/hold
=================== ========= ======== ======== ============== ==============
sps_time_base                 466      49       860.0 / 32.1   1111.6 / 19.3
sps_egress_launch             4,662    528      140.2 / 19.9   470.2 / 11.0
sps_play_pick                 5,712    585      263.6 / 41.2   528.4 / 36.3
sps_play_flush                2,422    294      836.6 / 28.8   1156.6 / 26.1
sps_play_issue                528      41       173.0 / 40.6   497.7 / 26.7
sps_play_arbiter    CREDITS 2 18,151   2,325    212.4 / 53.3   467.6 / 7.8
sps_pqueue          LEAVES 64 45,583   6,517    327.4 / 44.0   820.1 / 1.3
sps_egress_editor             17,729   2,367    615.2 / 30.2   1196.1 / 8.8
sps_rx_parser                 26,293   8,491    669.5 / 12.8   1053.5 / 4.4
sps_time_map                  32,789   10,515   383.0 / 16.1   623.0 / 7.6
sps_play_timer                78,272   14,756   129.5 / 40.1   813.9 / 8.5
sps_present_plane             7,844    2,415    276.5 / 11.1   569.6 / 9.0
sps_shaper_release            13,734   3,852    327.6 / 13.8   1061.4 / 8.3
sps_egress_reader             31,884   9,501    221.3 / 23.0   842.6 / 9.5
sps_buffer_writer             22,749   4,098    725.6 / 14.2   1087.5 / 9.2
sps_regs                      21,439   13,583   928.4 / 31.3   1183.7 / 18.0
sps_flow_lookup               23,639   10,937   495.9 / 29.8   643.0 / 9.2
sps_egress_buffer             29,577   13,575   716.3 / 51.6   1057.5 / 20.7
sps_stats                     57,590   29,228   266.1 / 43.4   989.3 / 8.4
=================== ========= ======== ======== ============== ==============

Cells are counted after layout and include the buffers added for hold. The
first seven rows were laid out before the final port and macro placement
scripts and have not been run again with them. sps_play_timer synthesizes to
64,685 cells, above the 40,000 limit, and has no size parameter, so it was
laid out whole, with its macros placed by the flow's own macro placer.

3 Open items
============

sps_merge left 7,511 router violations and 6 opens at its first attempt and
has not been run with the macro columns. The shaper's regulator and scheduler
hold the full-size queue and have no size parameter, so they are not laid
out. Reset recovery and removal are not timed, because ``rst_ni`` is a false
path in the unit layouts. The router gave 0 and 3,421 violations on two runs
of one netlist and placement, so a result can differ between runs.
