=================================
Basilicata-SPS implementation
=================================

1 Flow
======

The block is synthesized whole for ASAP7 at the slow corner with a 480 MHz
clock (``make synth``). At about 540,000 cells it is above the 40,000 at which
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

1.1 Reset timing
----------------

The constraints make ``rst_ni`` a false path. This is right for the top,
where the reset synchronizer (``sps_rst_sync``) asserts the reset at once and
releases it on a clock edge, and its output is timed to the reset pins as
recovery and removal. A unit laid out alone takes ``rst_ni`` from the
synchronizer's flip-flop through the top's reset tree, so its release must
meet recovery and removal at every asynchronous reset pin of the unit.

pnr/reset.tcl therefore removes the false path at the end of the floorplan
(``POST_FLOORPLAN_TCL``) whenever the design contains no reset synchronizer.
``rst_ni`` then keeps the port budget that the constraints give every data
input, measured from the reference clock pin of pnr/ports.tcl.

=================== ======= ==============================================
Check               Budget  Meaning
=================== ======= ==============================================
Recovery (setup)    625 ps  latest release after the clock edge at the port
Removal (hold)      40 ps   earliest release after the clock edge at the port
=================== ======= ==============================================

The false path is kept through synthesis and the floorplan's setup repair,
because the synthesized reset net drives every flip-flop from one port and
is only buffered in placement. The constraints that synthesis writes out
are unchanged.

The timer reports recovery and removal checks in a path group of their own
(``asynchronous``), which the routed timing of pnr/report.py includes in its
worst setup and hold slack. The report also prints the worst recovery and
removal slack over both corners, and marks a unit whose release was not
timed.

2 Sign-off
==========

A unit is signed off when every net is routed, the router reports no
violation, and neither corner has negative setup or hold slack, recovery and
removal included. Every unit was laid out with the final configuration and
the release of ``rst_ni`` timed. The units are listed below with their slack
in ps, measured by ``make pnr`` (layout and timing) and ``make signoff``
(``equiv-unit/<unit>``). Every routed netlist listed is equal to its RTL.
The regulator and the playout were split into parts after release 1.0
(Section 2.2). The units whose RTL changed were laid out and proved equal
again, and the others keep the figures of release 1.0. The bypass registers
of the shaper (sps_scheduler_bypass in the scheduler, the queue's next-root
outputs and the regulator's admit ports) changed sps_pqueue, sps_regulator,
sps_scheduler and sps_play_timer, and these four were laid out and proved
equal again on commit 6d4c5ad. The playout timer leaves the new outputs of
its queue unconnected, and its layout gave the same figures as before. The
registers, whose AXI4-Lite slave had moved to the common wrappers, were laid
out and proved equal again on commit 1a8f1f5. The playout's own logic is laid out with its parts as black boxes and proved
equal to its RTL with the same parts as black boxes (Section 2.2).

=================== ========= ======== ======== ============== ============== ================
Unit                Parameter Cells    Area um2 WC setup/hold  BC setup/hold  Recovery/removal
=================== ========= ======== ======== ============== ============== ================
sps_rx_parser                 34,836   14,542   619.3 / 17.8   993.4 / 6.0    700.8 / 107.8
sps_flow_lookup               23,883   10,964   592.3 / 37.3   693.8 / 9.0    841.2 / 81.9
sps_merge                     48,624   19,628   205.2 / 19.4   572.5 / 7.9    300.8 / 40.3
sps_buffer_writer             22,771   4,113    713.4 / 18.8   1092.0 / 12.8  1192.4 / 31.8
sps_regs                      21,335   13,571   555.8 / 20.6   668.6 / 17.1   730.9 / 86.2
sps_stats                     57,169   29,177   248.8 / 38.3   1035.1 / 10.9  621.0 / 163.0
sps_time_base                 369      42       858.7 / 14.4   1150.5 / 16.2  1204.6 / 16.2
sps_egress_reader             32,425   9,550    182.1 / 16.3   826.1 / 10.4   937.0 / 27.0
sps_egress_editor             17,735   2,367    610.8 / 20.2   1199.4 / 8.9   1285.5 / 17.4
sps_egress_buffer             30,021   13,606   785.6 / 41.7   1067.9 / 21.7  969.0 / 81.1
sps_egress_launch             4,440    501      202.6 / 14.7   517.5 / 15.8   1275.0 / 25.7
sps_time_map                  32,974   10,531   319.0 / 31.3   596.7 / 7.5    874.8 / 49.5
sps_play_arbiter    CREDITS 2 18,126   2,326    301.1 / 79.4   552.9 / 25.3   860.7 / 48.8
sps_present_plane             7,818    2,414    259.5 / 14.2   573.4 / 9.4    1073.6 / 50.9
sps_play_pick                 5,715    586      288.3 / 68.6   559.3 / 35.8   1192.2 / 51.5
sps_play_timer                79,422   14,710   161.8 / 43.8   829.5 / 8.1    457.5 / 70.5
sps_play_flush                2,405    292      858.1 / 40.7   1149.2 / 27.3  1186.1 / 53.0
sps_play_issue                537      42       211.8 / 15.0   517.0 / 14.4   1394.0 / 14.4
sps_play_search               1,862    235      172.4 / 10.5   505.6 / 7.7    1260.6 / 57.3
sps_play_output               9,831    1,281    707.6 / 13.1   1083.0 / 10.1  1123.3 / 54.0
sps_playout         CREDITS 2 71,995   42,663   175.8 / 18.8   521.6 / 7.7    575.0 / 24.2
sps_shaper_release            13,753   3,857    329.9 / 8.8    1087.5 / 8.5   1052.5 / 53.2
sps_pqueue          LEAVES 64 44,953   6,457    328.0 / 10.0   675.8 / 8.5    848.7 / 34.7
sps_regulator       FLOWS 64  86,774   15,412   154.4 / 35.7   819.1 / 6.6    528.3 / 40.5
sps_regulator_pipe            43,420   18,707   143.0 / 15.5   799.0 / 8.5    479.2 / 47.5
sps_scheduler       FLOWS 64  68,091   12,791   134.2 / 21.9   492.5 / 8.3    631.1 / 32.6
=================== ========= ======== ======== ============== ============== ================

Cells are counted after layout and include the tap cells and the buffers
added for hold, and the area includes the macros. The recovery slack is the
worse of the two corners, and so is the removal slack. The RTP parser holds
40 register files since its leg buffer grew to 512 beats. sps_play_timer
synthesizes to 64,685 cells, above the 40,000 limit, and has no size
parameter, so it is laid out whole. The shaper's regulator and scheduler
are laid out at 64 flows (``FLOWS``), the smallest size their queue takes.
They stay above 40,000 cells there, because the queue (sps_pqueue, which
takes 64 leaves at least) is about 40,000 cells alone. At the full size of
512 flows both units were proved equal to their RTL before the parameter
was added, by the equivalence checker on their synthesized netlists. The
regulator's flow pipeline (sps_regulator_pipe), which holds the flow
memories and the GCRA state but no queue, is laid out at the design's 512
flows.

2.1 Merge
---------

sps_merge holds 52 register files of 128 x 64 bits. Its first layout, with
the flow's own macro placer, left 7,511 router violations and 6 opens, most
of them spacing faults on M4, the layer of the macro pins. With the macro
columns of pnr/macros.tcl the register files stand in 8 columns of up to 7,
14.688 um apart, and every run routed with no violation. The global router
found no area above 113% of what the detailed router can fill, and the
detailed router cleared the 3,600 violations of its first pass in its
optimization passes. Of the 48,624 cells, 16,225 are tap cells, because the
register files set a core of about 61,600 um2.

The merge RTL was changed while this attempt was made, so it was laid out
three times. The table below gives each run, and the last one, on the RTL
as integrated, is the result in Section 2.

=============================================== ========== ===== ==============
Run                                             Violations Opens Slack ps
=============================================== ========== ===== ==============
Macro placer (first attempt)                    7,511      6     --
Macro columns, reset release not timed          0          0     7.9 (BC hold)
Macro columns, reset release timed              0          0     7.6 (BC hold)
Macro columns, reset release timed, final RTL   0          0     7.9 (BC hold)
=============================================== ========== ===== ==============

2.2 Regulator and playout parts
-------------------------------

The regulator was split into its event issue (sps_regulator_issue), its flow
pipeline with the flow memories and the GCRA state (sps_regulator_pipe) and
its timers (sps_regulator_timer), and the playout into its stages 4 to 6
(sps_play_search) and its release, FREE and counter output
(sps_play_output). sps_regulator keeps the decision, the entry and the
discard queue, and is laid out whole at 64 flows as before. Its issue and
timer are not laid out alone.

Synthesized at 64 flows, the regulator's timer takes 40,404 cells (its
queue), its pipeline 13,772 and its event issue 9,590. sps_regulator_pipe
synthesizes to 17,949 cells at 512 flows with a worst slack of +54.4 ps (from
``now_i``), so the paths from ``buffer_flow_i``, which missed 480 MHz by
12 ps in the regulator synthesized alone at 512 flows, now meet it. Its
52 macros set the size of its core, and 16,133 of its 43,420 cells after
layout are tap cells.

sps_play_search first held the slot metadata memory of 16,384 entries, 128
register files of 128 x 64 bits, and its global routing failed: 8% of the
die asked for more than the detailed router can fill, up to 233% near the
macro columns, and 4,869 nets had to cross an edge with 4,707 tracks. The
memory stays in the playout's own logic, where it was before the split, and
sps_play_search, logic only, routed clean at the first run.

The playout's own logic is laid out as the unit sps_playout at
``CREDITS=2``, the value of the top (``make pnr PNR_UNITS=sps_playout``).
Synthesis keeps the eight parts that it instantiates as black boxes
(``PNR_BOXES_sps_playout``, with sps_play_pick inside the arbiter), and
pnr/partition.py takes them out of the netlist. Every net between the own
logic and a part then becomes a port of the layout, 354 inputs and 625
outputs, which carries the port budgets of the constraints as the ports of
the parts did in their own layouts. The playout assembled from these
layouts is therefore not timed as one. The own logic synthesizes to 13,518
cells, among them 136 macros: the 128 register files of the slot metadata
memory (16,384 x 60 bits) and four each for the play state and ring
memories of 512 entries.

It was laid out twice with the settings below, which pnr/config.mk sets for
this unit alone.

=========================== ========================= =========================
Setting or result           Run 1                     Run 2
=========================== ========================= =========================
Core utilization            25%                       20%
Core                        401 x 401 um              448.5 x 448.5 um
Placement density           0.45                      0.50
Channel, gap between rows   18 um, 4 um               18 um, 4 um
Order of the macros         by name                   by read connectivity
Ports                       top, bottom, right edges  right edge
Global routing overflow     53,277 tracks, up to 320% 21 tracks, up to 101%
Router violations, opens    not routed                0, 0
=========================== ========================= =========================

The read selection of the memory joins 128 banks of 60 bits. Synthesis
builds its first level from banks whose row numbers agree in their three
low bits, so one gate joins rows 3, 35 and 67, and in the order of their
names these banks stood in columns far apart. With ports on three edges
the placer also spread the pipeline stages over the macro columns. In
run 1, 4.1% of the die asked for more than the detailed router can fill,
and 4,387 nets, most of them gates of the read selection, had to cross an
edge of 3,209 tracks in the middle of the array. For run 2,
pnr/macros.tcl places each bank after the banks that share the most cells
within two stages of its read data (``MACRO_ORDER = connectivity``), and
every port lies on the right edge, beside the last column. The detailed
router cleared the 2,627 violations of its first pass. A second run with
the same settings gave the same netlist.

The result of run 2 is given below.

=========================== ==================================================
Figure                      Value
=========================== ==================================================
Cells after layout          71,995, of which 42,358 are tap and end cap cells
Macros                      136, 38,202 um2
Core                        448.5 x 448.5 um, 201,174 um2
Utilization                 21.2% (42,663 um2 of cells and macros)
Routing                     every net routed, no violation, no open
WC setup / hold             175.8 ps / 18.8 ps
BC setup / hold             521.6 ps / 7.7 ps
Recovery / removal          575.0 ps / 24.2 ps, the worse of both corners
Equivalence                 equal (``make equiv-unit/sps_playout``)
Run time, memory            under 3 minutes on 4 cores, 2.0 GB
=========================== ==================================================

The latest path runs from the commit register (``last_q``) to the present
plane's write bits (``u_plane_wr_bits_i``), and the least hold slack is at
``last_q`` at the BC corner. The equivalence checker compares the RTL of
sps_playout, with the same parts as black boxes, with one flat module of
the parts and the routed netlist, which pnr/partition.py joins. An instance
of the own logic would prefix the names of its registers, which the checker
pairs with those of the reference. It compared 294 outputs and 21,426 pins
of 144 boxes (the 136 macros and the 8 parts) and found them equal.

The whole design synthesized on commit 6d4c5ad, with the shaper's bypass
registers (``make synth``), has a worst slack of +55.2 ps, 540,660 cells,
114,248 registers, 640 macros and 264,492 um2. The gate-level test
(``make gate``) passes on its netlist, with 49 registers read and the 80
frames of one flow sent and counted.

3 PTP core
==========

The PTP core (sps_ptp_top) is synthesized and laid out as a block of its
own, from its file list (rtl/sps_ptp_top.f) and its constraints
(syn/sps_ptp_top.sdc), with the layout configuration of the engine
(pnr/config.mk) and the same 480 MHz clock. The figures in this section were
measured on commit 0d3ec94 of the RTL, except where a table gives another
commit.

The whole core at four ports, synthesized on commit 64a6f50, gives the
figures below (``make synth-ptp``).

========================== ================
Figure                     Value
========================== ================
Cells                      147,760
Registers                  39,862
Memory macros              8
Area                       25,039.9 um2
Worst slack                +147.6 ps
Layout estimate, derated   -33.8 ps
========================== ================

The worst path of the netlist lies in the servo's PI multiplier. The
estimate includes the 10% derate of synthesis. Its latest path lies in the
matcher (``s3_extra_q`` to ``s4_low_q``, +169.2 ps in the netlist), which
meets the clock when the matcher is laid out alone.

3.1 Units laid out
------------------

At about 147,800 cells the core is above the 40,000 at which a block is
laid out whole, so each unit is laid out alone at the size it has in the
core (``make pnr-ptp``). A receive or transmit port takes its port number as
an input, so one layout of each stands for the four ports. Every unit routed
with no violation and no open at the first run, and no layout setting was
changed.

The clock, the matcher, the servo and the registers changed after their
first layout at 0d3ec94. They were laid out again on commit 5bf11a3, two at
a time on two cores each (``make pnr-ptp-unit/<unit>``), and their routed
netlists checked again (``make equiv-ptp-unit/<unit>``). The servo changed
once more, because its step event is now withheld with its results, and
was laid out and checked again alone on commit 83cbc3f
(``make pnr-ptp PTP_PNR_UNITS=sps_ptp_servo``, then ``make signoff-ptp``
with the same unit). The matcher and the registers changed once more,
because the matcher now sends a count of two stale drops and a core counter
adds two events in one cycle. Both were laid out on commit 64a6f50, one
per run on two cores (``make pnr-ptp PTP_PNR_UNITS=<unit>``), and their
routed netlists proved equal (``make equiv-ptp-unit/<unit>``). A later
commit added cover points to the counters, which synthesis leaves out. The
other three units are unchanged since 0d3ec94.
The units are listed below with their
slack in ps, the verdict of the equivalence checker on the routed netlist
(``make signoff-ptp``) and the commit of the RTL that they were measured on.

================= ======= =========== ====== ======== ============= ============= ================ ===========
Unit              Commit  Synthesized Cells  Area um2 WC setup/hold BC setup/hold Recovery/removal Equivalence
================= ======= =========== ====== ======== ============= ============= ================ ===========
sps_ptp_rx_port   0d3ec94 8,902       11,031 1,418    460.0 / 16.3  776.7 / 9.0   1224.9 / 25.9    equal
sps_ptp_tx_port   0d3ec94 13,664      16,980 2,226    413.9 / 9.9   776.6 / 9.3   959.1 / 27.6     equal
sps_ptp_clock     5bf11a3 10,006      12,839 1,672    172.0 / 14.8  825.1 / 8.9   1046.6 / 38.3    no answer
sps_ptp_match     64a6f50 8,385       10,327 1,387    302.1 / 19.9  719.8 / 10.1  1195.3 / 20.5    equal
sps_ptp_servo     83cbc3f 10,739      12,880 1,657    308.9 / 16.1  725.4 / 10.2  1140.2 / 29.5    equal
sps_ptp_records   0d3ec94 31,843      39,454 7,262    587.3 / 27.6  690.7 / 17.5  1020.5 / 25.8    equal
sps_ptp_regs      64a6f50 21,036      26,326 3,537    510.4 / 12.4  667.4 / 11.0  721.6 / 104.4    equal
================= ======= =========== ====== ======== ============= ============= ================ ===========

The synthesized cells are those of the unit synthesized alone for its
layout. The cells after layout include the tap cells and the buffers added
for hold, and the area includes the macros. The record queue holds the
eight register files of the core and is the largest unit, at 39,454 cells
after layout, of which 3,585 are tap and end cap cells.

At 5bf11a3 the clock synthesized alone has a worst slack of -22.1 ps, on
one path from the input ``perout_cfg_i`` to ``u_perout.target_q``. It is
laid out all the same, and its routed netlist meets the clock with
+172.0 ps at the slow corner.

The equivalence checker gave no answer on the clock. At 0d3ec94 it ran out
of its budget of 1,800 s in ``make signoff-ptp`` and again of 3,000 s
(``make equiv-ptp-unit/sps_ptp_clock EQ_WALL=3000``). Both runs left the
same 206 compare points undecided, all in the next edge of the periodic
output (``u_perout.target_q`` and ``u_perout.ahead_q``), whose logic spans
14,222 gates over 240 inputs and registers. At 5bf11a3 it ran out of its
budget of 1,800 s once more (``make equiv-ptp-unit/sps_ptp_clock``) and
left 206 compare points undecided, each spanning up to 14,460 gates over
240 inputs and registers. The clock is therefore not proved equal to its
RTL at either commit.

3.2 Logic of the top
--------------------

The core's own logic outside its units takes 8,088 cells in the synthesis
of the whole core. It contains the register stage that selects the messages
of the slave port for the matcher (two messages of 431 bits, each chosen
from four ports), the matcher's copy of its configuration, the reset
synchronizer, the synchronizers of the two external events and the gating
of the transmit handshakes in reset. This logic is not laid out alone. Its
latest path has a slack of +935.0 ps in the synthesis of the whole core
(``make synth-ptp``), and the gate-level test runs through it. It is not
proved equal to its RTL. The whole synthesized core can only be checked with
the checker's control rule off, because the reset synchronizer drives the
resets of every unit, and that check was stopped after 14 minutes without
an answer.

3.3 Gate-level test
-------------------

``make gate-ptp`` runs syn/sps_ptp_gate_tb.sv on the netlist of
``make synth-ptp``, with the platform's cell models and no timing, from
unknown state. The test makes the checks below.

============================ =================================================
Check                        Expected
============================ =================================================
Control outputs              known in reset and in every cycle after it
Registers after reset        ID, VERSION, CONFIG and 15 reset values read
                             with an OKAY response, an unmapped address with
                             SLVERR
Transmit paths after reset   one abort beat on each, the first frame on
                             port 1 dropped and counted in TX_RESET_DROP
Sync on transmit path 1      leaves unchanged, one record, TX_EVENT of 1
Sync on receive tap 0        one record, RX_EVENT of 1
Records                      source, port, domain, type, sequence and source
                             port as sent, stamp within 50 ns after the time
                             of the first beat
============================ =================================================

The test passed, last on the netlist of commit 64a6f50. The control outputs
were known from the start of reset to the end of the run at cycle 291, and each stamp equalled the time of its
frame's first beat at the port. ``make gate-ptp-rtl`` gives the same result
on the RTL.

4 Open items
============

The regulator and scheduler are laid out only at 64 flows, above the 40,000
cells at which a unit is laid out alone, and they have no testbench of
their own at that size. Of the regulator, only the flow pipeline is laid out
at 512 flows. The router gave 0 and 3,421 violations on two runs of
one netlist and placement, so a result can differ between runs. A change to
the RTL of a unit needs its layout and equivalence check to be run again,
because the figures above hold for the RTL that they were measured on.
The clock of the PTP core and the core's own logic are not yet proved equal
to their RTL (Sections 3.1 and 3.2).
