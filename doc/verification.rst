==============================
Basilicata-SPS test plan
==============================

1 Approach
==========

The block is checked against one transaction-level reference model in
``dv/model/sps_model``, written from the interface specification without the
RTL. The top-level testbench in ``dv/tb/top`` drives both receive legs, the
transmit port, the packet memory and the control port of ``sps_top``, and its
scoreboard compares every transmitted frame, memory access and counter with
the model. The units whose rules are hardest to reach from the ports have
testbenches of their own. The merge testbench runs the shared model's merge
and its designer's reference side by side. The time map is compared with
exact rational arithmetic and the shaper with a cycle model, cycle for cycle.

Every testbench starts from a random initial state on a fixed seed, which is
printed and can be changed with ``make test SEED=N``. Assertions are compiled
in every run. SymbiYosys proves the properties that simulation reaches least
easily, each also written as a concurrent assertion bound into its unit's
testbench. One-line faults of ``dv/mutants/mutants.tsv`` show that the tests
catch broken logic, and ``make coverage`` measures line and branch coverage
and the cover points below.

2 Testbenches
=============

The testbenches and their references are listed below. Each runs under
``make test``.

================== ============================== ===========================================
Testbench          Design under test              Reference
================== ============================== ===========================================
dv/tb/top          sps_top                        Shared model, scapy, tshark, memory monitor
dv/tb/ingress      parser, lookup, buffer writer  Unit reference and the model's parser
dv/tb/merge        sps_merge with slot manager    Shared model's merge and designer reference
dv/tb/playout      sps_playout                    Unit reference
dv/tb/time_map     sps_time_map                   Python fractions
dv/tb/shaper       sps_shaper, sps_pqueue         Cycle model of the shaper, heap reference
dv/tb/shaper       sps_shaper in a rate harness   Exact schedule in integers, outside CI
dv/tb/egress       sps_egress                     scapy rebuild of each rewritten frame
dv/tb/regs         sps_regs, sps_stats            Register and counter reference
dv/model/tests     the model itself               Hand-worked cases, delay bound, Policy 2
dv/tests           sw/include/sps_regs.h          sps_reg_pkg
================== ============================== ===========================================

3 Invariants
============

The guarantees of the interface specification (Section 17.1) are checked as
listed below. A top-level check runs in every top-level test.

======================================== ============================================= ==========================================
Invariant                                Check                                         Also shown by
======================================== ============================================= ==========================================
Each extended sequence number leaves     Scoreboard, per flow, on the tshark-decoded   Merge testbench (duplicates, wrap);
at most once and in ascending order      capture                                       formal: slot manager, egress reader
A packet inside the window before its    Scoreboard against the model, with the        test_full_scale, test_merge_cases,
deadline is delivered                    write latency bound of 2.3 us enforced        test_review_cases
GCRA(X,0) and GCRA(T,tau) at the flow's  Scoreboard at every departure, and at the     Shaper testbench (random_conformance,
fixed-point values                       port in runs without late launches            long_run_rate, cycle cases)
At most one packet of a flow in the      Shaper cycle model                            tb_shaper_places
scheduler
Class I first, earliest due date first,  Scoreboard against the model's EDD queue;     test_scheduling, test_full_scale; shaper
equal due dates in entry order           equal due dates of packets released together  cycle cases equal_due_dates,
                                         counted, not compared (Section 12.3)          class_one_first, same_release_time
No slot read before its write; no flow   Memory monitor (dv/tb/top/monitor.py) on      Formal: buffer writer, slot manager
outside its ring                         every AXI handshake                           
======================================== ============================================= ==========================================

4 Features
==========

Each feature of the interface specification is exercised by the tests below.
Top-level tests are named by module and case.

===================================== ========= ===============================================================
Feature                               Section   Tests
===================================== ========= ===============================================================
Frame acceptance and drop reasons     7         test_datapath.parser_drop_reasons, test_rx_parser (all)
Lookup, staged commit, 2,048 keys     8         test_flow_lookup (test_2048_keys, test_commit_during_lookups),
                                                test_full_scale.full_scale_run, test_registers.lookup_registers
Sequence extension and wrap           9.2       test_datapath.sequence_wrap_opposite_sides, merge wrap_with_legs_apart,
                                                start_below_32bit_wrap
Decisions, late, too far, duplicate   9.3, 10.2 merge every_decision, window_boundaries, discard_holds_base_t3,
                                                held_base_no_resync
Resync after a sender restart         9.4       test_merge_cases.restart_new_ssrc_with_skew, restart_same_ssrc_continues,
                                                merge resync_new_ssrc, resync_same_ssrc_case1, stale_expiry_case2,
                                                run_length_at_most_ring
Restart of an empty flow at a resync  9.4, 17.2 test_review_cases.empty_flow_restarts_at_resync,
                                                resync_stands_while_a_packet_is_held, dv/model/tests (merge and block),
                                                merge restart_empty_flow_u2, restart_after_held_slot,
                                                restart_held_by_free_in_flight, restart_held_by_claim_in_flight,
                                                restart_back_to_back, restart_by_late_run,
                                                test_playout test_restart_moves_p
Per-leg loss and order                9.5       test_datapath.lossy_legs_merge, merge random_two_legs_seed1 to 3
Window base and FREE                  9.6       merge free_without_advance_case6, discard_holds_base_t3,
                                                test_review_cases.held_packet_ring_of_4 and _16
Packet memory writes                  10.3      test_buffer_writer (all), test_errors.write_error_responses,
                                                test_errors.exclusive_okay_is_success
Time map                              11.1      test_time_map (test_day_of_media, test_jump_limit, test_map_limit),
                                                test_merge_cases.timestamp_step_corrected_by_map_limit
Storage, discards, release, gap skip  11.2-11.3 test_playout (all), test_merge_cases.gap_filled_by_lagging_leg,
                                                test_review_cases.stored_after_overdue_release
Regulator, entry, delta               12.1      tb_shaper first_packet_delta, idle_flow_delta; cycle delta_case_tie_break
Scheduler and port pacer              12.3      tb_shaper saturated_port; cycle port_rate_change, random_mixed,
                                                same_release_time; test_full_scale.full_scale_run (512 flows);
                                                test_scheduling.edd_order_under_congestion (top level)
Bypass registers                      12.3-12.4 cycle buffered_pair_spacing, registers_full, bypass_due_against_root,
                                                held_register_passed, register_waits_for_queue, bypass_exact_hold,
                                                register_entry_guard, root_change, class_two_in_register,
                                                equal_keys_register_and_root, bypass_peak_hold; test_port_lag (all)
Shaper timing                         12.5      tb_shaper_cycle (all cases, cycle for cycle)
Rewrite and checksums                 13.2      test_egress test_rewrite_random, test_checksum_carries; every top-level capture
Launch hold and late launch           13.3      test_egress test_launch_hold, test_late_launch_stall,
                                                test_errors.tready_stall_across_launch_times
Read errors                           13.4      test_egress test_read_errors, test_errors.read_error_responses
Flow lifecycle                        14        test_errors.flow_deleted_under_write_stall, test_full_scale.full_scale_run,
                                                test_registers.flow_commands
Reset and initialization              15        test_reset (all, frame_in_first_cycle_after_reset and
                                                commands_refused_until_init_done among them),
                                                tb_regs first_cycle_after_reset, reset_in_traffic, each unit's reset test
Concurrent requests                   16        merge copies_in_consecutive_cycles, free_and_packet_same_word,
                                                test_datapath.same_cycle_copies, tb_regs bus_ordering, counters_racing
Registers, access and write strobes   4         test_registers (all, write_strobe_rules among them), tb_regs register_access,
                                                dv/tests/test_reg_header.py
Counters and interrupt                5, 6      tb_regs counters_directed, interrupt, test_registers.interrupt_mask_and_clear,
                                                test_full_scale.full_scale_run (every counter of the legs and 512 flows)
Line rate at 128-byte frames          18        test_line_rate.line_rate_128_byte_frames, test_port_lag (all),
                                                Section 6
Writes outstanding and write stalls   7.3, 18   test_performance.writes_outstanding, awready_stall_copies,
                                                awready_stall_new_packets, bresp_stall_new_packets
Single flow at 32 Mpps                18        test_performance.single_flow_rate
Extraction and lookup rates           18        tb_shaper extraction_rate, test_flow_lookup test_lookup_rate
System time and its wrap              2.3       test_datapath.system_time_wrap, tb_shaper time_wrap_and_idle
Long-run rate of the 14.32 rates      12.2      cycle long_run_rate against the exact schedule in fractions; proof of
                                                sps_regulator_pipe (TDT exact); ``make test-rate-long`` (200 ms)
Delay bound and Policy 2 admission    12.4      dv/model/tests/test_model_gcra_bound.py, tb_shaper reference_setup
===================================== ========= ===============================================================

5 Corner cases
==============

The corner cases named in the requirements are covered as follows.

====================================================== ================================================================
Case                                                   Tests
====================================================== ================================================================
Sequence wrap with the legs on opposite sides of it    test_datapath.sequence_wrap_opposite_sides, merge wrap_with_legs_apart
One leg silent, then returning at maximum skew         test_datapath.silent_leg_returns_at_maximum_skew, merge silent_leg_returns
The same sequence number on both legs in one cycle     test_datapath.same_cycle_copies, merge copies_in_consecutive_cycles
Equal due dates                                        test_scheduling, tb_shaper equal_due_dates, cycle equal_due_dates
Packets of several flows with one release time         cycle same_release_time
Eligible time equal to arrival (the delta case)        cycle delta_case_tie_break, tb_shaper first_packet_delta
A flow deleted while its slots hold packets, under     test_errors.flow_deleted_under_write_stall
DRAM backpressure
Reset in mid-traffic, access in the first cycle        test_reset (all), each unit's reset test
====================================================== ================================================================

6 Line rate
===========

The line-rate tests offer frames of 124 bytes on the stream (128 bytes with
the FCS) at exactly the rate of the transmit port at the reset values of
PORT_RATE and PORT_OVERHEAD, one frame every 11.84 ns (84.46 Mpps). Frame k
starts in cycle floor(k × 5.6832), and its flow is chosen by smooth weighted
round robin over the shares, so that the packets of each flow are spread
evenly. Each RTP timestamp follows the frame's arrival at the flow's TICK, so
with a TICK of 100 ns about eight packets fall due together. The packet
memory answers reads and writes after 500 ns, EGRESS_LATENCY is 1,400 ns and
every ring is at least the size that the rule of Section 4.3 of the
interface specification gives.

The departure of a frame is the ``now`` of its first beat on the port, which
the launch hold places at the scheduler's departure. Its lag is that time
minus the first departure and the port slots of the frames sent before it,
so a port that misses a slot for good or drops a packet shows a lag that
keeps growing. Each test requires the checks below.

* Every offered packet is transmitted, and the scoreboard finds each one
  once and in order per flow, with the model's counters.
* The lag of every departure lies between −7 ns and the bound of its test.
* RXC_BUF_OVERFLOW, RXC_DESC_OVERFLOW, FLC_LATE, FLC_TOO_FAR, FLC_OVERRUN,
  FLC_STALE, FC_SKIPPED, FC_DISCARDED and FC_LATE_LAUNCH are zero, and
  RXC_NOT_READY counts only the frame in progress at reset.

The bound is taken from the interface specification, not from a run. It is
the sum of one TICK (a flow's anchor places its deadlines up to one TICK
after its arrivals), two cycles per packet of a batch due together (one
regulator test for its entry and one for its departure), the 34 cycles in
which a flow's third packet follows its two buffered ones (the credit round
trip of about 24 cycles and the 10 cycles to the test of its RELEASE), the
departure granularity of 33 ns, the pacer slack of 4 ns and the 3 ns step
of ``now``. The floor of −7 ns is the pacer slack and the step
of ``now``. Each test writes its port rate, lag and growth to a text file
of the build folder and its departures to a CSV file beside it.

The tests are listed below.

============================================== ============================================ =========
Test                                           Traffic                                      Lag bound
============================================== ============================================ =========
test_line_rate.line_rate_128_byte_frames       12,000 packets, copies on both legs two      248 ns
                                               cycles apart, eight flows weighted 8, 6, 4,
                                               3, 2, 2, 1 and 1, TICK 100 ns, DELAY
                                               4,000 ns, RATE_T at 1/0.7 of each flow's
                                               rate, rings of 512, awready low for 400 ns
                                               halfway, at most 64 reads outstanding
test_port_lag.three_flows_shared_deadlines     10,000 packets on leg 0, three flows of 36,  248 ns
                                               32 and 32 %, TICK 100 ns, DELAY 3,000 ns,
                                               RATE_T and RATE_X zero
test_port_lag.three_flows_distinct_deadlines   10,000 packets on leg 0, three flows of 34,  116 ns
                                               33 and 33 %, TICK 1 ns, so that no two
                                               packets share a deadline, DELAY 3,000 ns,
                                               RATE_T and RATE_X zero
test_port_lag.eight_flows_paced                12,000 packets on leg 0, eight flows of 30,  248 ns
                                               20, 15, 10, 10, 5, 5 and 5 %, TICK 100 ns,
                                               DELAY 3,000 ns, RATE_T at 1.5 and RATE_X at
                                               3 times each flow's rate, TAU 20 µs
============================================== ============================================ =========

7 Review findings
=================

Each finding of the design review names the test or run that covers it in
the last column of its row in the design review document. T2 is covered by
test_review_cases.stored_after_overdue_release, which reaches both stated
outcomes, and T3 by held_packet_ring_of_4 and held_packet_ring_of_16 and the
merge case discard_holds_base_t3. U2 is covered by
test_review_cases.empty_flow_restarts_at_resync, in which the flow empties
and the next resync restarts it, and by resync_stands_while_a_packet_is_held,
in which a resync beyond the window stands while a packet is stored and a
later one restarts the flow. The model's own tests hold the same two cases at
the merge and at the block. U5 is stated in the specification and has no
test. Y1 is covered by the cycle case same_release_time, which shows the
entry orders that Section 12.3 leaves free, and by equal_due_dates, which
checks entry order among equal due dates against release order. At the top
level the scoreboard compares entry order only between packets whose entries
in the model lie at least 50 ns apart, the spread of the block's entry lag,
and counts the pairs of equal due dates released together without comparing
them. Both top-level checks that compare order met only such pairs: the 31
pairs of test_scheduling that the check had compared by flow number were all
released together.

8 Proofs
========

The proofs of ``make formal`` are listed below. A bounded proof gives its
depth, and ``make -C formal deep`` runs the same properties deeper.

==================== ===================================================== =====================
Unit                 Properties                                            Kind
==================== ===================================================== =====================
sps_fifo,            Order, nothing lost, duplicated or changed            Complete
sps_ram_fifo
sps_egress_reader    At most 64 reads outstanding, one burst and one FREE  Complete (induction)
                     per departure
sps_egress_reader    Bursts and FREEs in departure order, with their slot  Bounded, depth 14
                     and length
sps_pqueue           Least leaf shown, a popped leaf not shown again,      Bounded, 22 to 26
                     progress within the update latency
sps_slot_manager     A claim accepted exactly when its slot is free,       Bounded, depth 16
                     duplicate or overrun by lap, claimed count per flow
sps_buffer_writer    WRITTEN, AW and W in decision order, one per          Bounded, 10 to 14
                     decision, leg space and credits returned once
sps_counter_bank     No increment lost or counted twice across reads and   Bounded, depth 14
                     clears
sps_regulator_pipe   Each departure writes TDT = max{ADT, TDT} + L x       Complete (8-step
                     RATE_T with all 32 fraction bits, from the TDT last   induction), at 2 and
                     written for its flow; the first entry writes TDT =    4 flows
                     ET; nothing else writes TDT; the memory holds each
                     flow's TDT
==================== ===================================================== =====================

The proof of sps_regulator_pipe (``make formal``, tasks tdt_prove and
tdt4_prove) assumes what the shaper around the pipeline guarantees: the
departures of one flow at least five cycles apart (the scheduler extracts a
flow at most once in six cycles) and no departure of a flow behind its first
entry (a first entry needs the flow out of the scheduler). The bound
sps_regulator_pipe_sva.sv checks both as assertions in every shaper run,
with the properties. The period is the departure's L x RATE_T as the
scheduler returns it, carried from the release stage's multiplier in
PROD_W = 58 bits with its 32 fraction bits. With the recursion exact, the
long-run rate of an uncontended flow is 1/RATE_T exactly, and what is left
to measure is the departure band. ``make test-rate-long`` runs one flow at
100 Gb/s for 200 ms of simulated time in sps_shaper_rate_tb, which drives
the shaper from the simulator, so that its band and drift resolve 0.01 ppm.
The cycle testbench's run of the same check spans 20 µs at that rate. On
this revision the run took 88 minutes on the shared machine and gave
2,000,001 departures over 0.200000 s within -0.186 to 0 ns of the exact
schedule, a drift of -0.000931 ppm against a resolution of 0.0100 ppm, and
a 14.32 error of -0.000931 ppm. The departures fall every 100 ns exactly, at
the requested rate, and the drift is the 14.32 error: the exact schedule of
the configured rate moves 0.19 ns over the run and stays inside the first
whole ns.

9 Cover points
===============

The cover points are the ``SPS_COVER`` properties in the RTL. ``make
coverage`` reports each as hit or missed over the unit and top-level runs, and
a missed one fails the target. The groups below show what they are for.

============= ==========================================================================
Unit          Cover points
============= ==========================================================================
ingress       back-to-back one-beat frames, leg buffer and descriptor overflow, a flush
              with a new first beat, both legs in one cycle, a commit and a table read
              under traffic, lookup output full, buffer writer drop and accept in its
              finish cycle, commands behind writes, B held
merge         state forwarding at each distance, resync and far resync, loss and restart
              per leg, slot word hits at distance one and two, overrun, word FREE,
              credit empty, FREE waiting and contending, stale by sequence, FREE that
              moves B
playout       release, skip, late copy, flush, time map forwarding, hold and jump
shaper        bypass extraction, second register taken, both registers full, entry into
              the queue, a held or waiting register packet passed by the root, a hold or
              wait ending in the cycle of its extraction, an extraction after a root
              change, an extraction held by the guard
egress        64 reads outstanding, rready low, read error, launch held and late
regs          refused command, drained flow, command stall, interrupt set and clear in
              one cycle, counter forwarding, deferral, read with an event, AXI4-Lite
              channel orders
common        a RAM read and write of one address in one cycle, release of the reset
              synchronizer
top           the step of the upper word of ``now`` at the wrap of ``sys_time_i``
============= ==========================================================================
