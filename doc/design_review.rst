=============================
Basilicata-SPS design review
=============================

The architecture was reviewed before design work began. Concrete cases were
worked through it step by step, among them operations that meet on the same
state, full queues, errors and resets in mid-operation, and its budgets were
recomputed. Each fault below was shown with a failing case and the
architecture was changed. Findings 1 to 12 come from the review of the first
architecture, and findings S1 to S6 from the review of the fixed one. Finding
T1 was measured by the line-rate test and changed the architecture again, and
findings T2 to T5 come from the review of that change. T3 was later fixed
by advancing B only on egress FREEs, and findings U1 to U5 come from the
review of that change. U2 was later fixed by restarting an empty flow at a
resync, and findings V1 to V8 come from the review of that change. Finding
W1 was measured by the performance test, and findings X1 to X4 come from
the review of its fix. Finding Y1 comes from the code review of release 1.0.
Finding Z1 was measured by the line-rate tests and changed the architecture
again, and findings Z2 to Z8 come from the review of that change. The fixes
are specified in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 34 12

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A sender restarts while leg 1 lags leg 0. A single resync run shared by
       both legs is cleared by the lagging leg's in-window packets of the old
       stream and restarted by the new ones in between, so it never reaches K
       and the new stream is dropped. If it does resync, two old packets in a
       row from the lagging leg resync back and an old packet is sent twice.
     - High
     - One resync run per leg. The SSRC is learned per flow, and packets of
       the previous SSRC, or that map under the previous offset to just below
       the resync point, are dropped as stale instead of becoming candidates.
     - Top level: restart_new_ssrc_with_skew, new_stream_inside_old_range_is_stale. Merge testbench: resync_new_ssrc, random_two_legs
   * - 2
     - K = 2, a restart gap of 10 and leg B 5 packets behind. The K-th
       candidate maps to H + 1, so leg B's copy of the first, dropped
       candidate lands on the old stream's last sequence number and is
       dropped as a duplicate although it reached a leg.
     - Medium
     - The run's first packet maps to H + 1, so late copies of the dropped
       candidates fall into the window.
     - Top level: restart_new_ssrc_with_skew (every packet of the new stream delivered once)
   * - 3
     - A frame of flow 7 waits at the merge under DRAM backpressure while
       software deletes flow 7 and creates it again with a new ring and key.
       The old packet becomes the new flow's START, is written into the new
       ring and leaves with the new headers.
     - High
     - The disable travels in order behind the packets already looked up,
       and the flow stays busy until the disable has passed through.
     - Top level: flow_deleted_under_write_stall
   * - 4
     - A flow idles for 40 hours. Stored times compared modulo 2^48 ns look
       38 hours in the future, so the flow, or the whole port through the
       pacer, stalls for 38 hours. A cleared G at enable hits the same case
       half of the time.
     - High
     - Internal time is 64-bit integer nanoseconds with a wrap count above
       the 48-bit input, so stored times do not wrap. Only queue keys, which
       stay within seconds of now, are compared serially.
     - Shaper testbench: start near the 48-bit wrap and after an idle past 2^48 ns. Time map testbench: 48-bit wrap
   * - 5
     - 100 kpps, delay 2 ms, leg B 500 µs behind, leg A loses 1000 to 1019.
       The timer is set for 1020, leg B's copies arrive 1.5 ms early but
       cause no evaluation, so 1000 leaves 200 µs late and 1000 to 1020
       leave as a burst.
     - Medium
     - A stored packet with an earlier deadline re-arms the flow's playout
       timer, so each packet is released at its own deadline.
     - Top level: gap_filled_by_lagging_leg. Playout testbench: lagging copy released at its own deadline
   * - 6
     - T = 1000 ns and τ = 5 ns. The path from G to departure adds about
       21 ns to each packet, TDT restarts from ADT each time, and the flow
       runs 1.5 % slow (15 % at T = 100 ns).
     - High
     - G subtracts λ, the shortest time from entry to departure, in place of
       the reference document's one slot. The specification states λ and
       the smallest τ that keeps the long-run rate exact.
     - Shaper testbench: long_run_rate, conformance at every departure
   * - 7
     - X = 200 ns and an egress latency of 600 ns. ``tready`` held low for
       200 ns launches packet k − 1 late and packet k 100 ns after it, which
       breaks GCRA(X, 0) at the port.
     - Medium
     - No datapath change. The launch hold keeps the scheduler's spacing
       while no late launch occurs, a late launch is counted and raises an
       interrupt, and the port is specified to conform only while none
       occurs.
     - Top level: tready_stall_across_launch_times. Egress testbench: late launches under a tready stall
   * - 8
     - The merge's update from one packet to the next of the same flow (a
       three-operand add, 32-bit extension, 32-bit window compares and a
       select) takes about 3.4 ns against a 2.08 ns cycle.
     - High
     - The window test is done in window-relative 16-bit form, and the
       32-bit extended sequence number is formed outside the loop.
     - Merge testbench: copies_in_consecutive_cycles. Synthesis of the merge at 480 MHz (make synth)
   * - 9
     - A 32-cycle loop from a departure through the playout to the next
       entry holds a flow that carries 25 % of the port's 128-byte packets
       to 71 % of its rate.
     - High
     - The regulator holds one released packet per flow with its GCRA
       products computed ahead, so the next entry follows a departure within
       6 cycles. A single flow is limited to 32 Mpps, as specified.
     - Shaper testbench: loop latency. Top level: line_rate_128_byte_frames
   * - 10
     - Descriptor queues of 16 entries cover only 190 ns at 128 bytes, so a
       350 ns DRAM write stall, the flush of a 16,384-slot ring, or both
       legs carrying new packets against 500 ns write responses (85 writes
       outstanding against 64) drop frames.
     - High
     - Descriptor queues of 128 entries per leg, packets ahead of FREEs at
       the merge, and 128 writes outstanding.
     - Top level: line_rate_128_byte_frames (no drop under a 400 ns awready stall and 500 ns write responses)
   * - 11
     - A 32-bit extended sequence number wraps after 50 s at 84.5 Mpps or
       67 min at 1 Mpps. With plain comparisons every later packet is late
       and the flow does not recover.
     - High
     - All sequence comparisons are serial, and the live spread stays far
       below 2^31.
     - Merge testbench: start_below_32bit_wrap
   * - 12
     - 4 × 512 entries for 2,048 keys is a load of 100 %, above the limit of
       about 98 % for a 4-way cuckoo table, so the required keys cannot all
       be placed.
     - Medium
     - 4 × 1,024 entries with a 10-bit H3 index.
     - Lookup testbench: 2,048 keys placed by staged commits
   * - S1
     - A resync that keeps the SSRC makes the previous SSRC equal the
       current one, so every later packet matches the previous SSRC and is
       dropped as stale for good.
     - High
     - The previous-SSRC test applies only when the previous SSRC differs
       from the current one. After a resync that kept the SSRC only the
       previous-offset test is used.
     - Top level: restart_same_ssrc_continues. Merge testbench: resync_same_ssrc_case1
   * - S2
     - The stale tests never expire. A later packet of the current SSRC that
       maps under the previous offset to within N below the resync point is
       dropped, and a main sender that returns with the previous SSRC is
       dropped for good.
     - High
     - Both stale tests apply only within STALE_WINDOW of the resync.
     - Top level: stale_test_expires. Merge testbench: stale_expiry_case2
   * - S3
     - A timestamp step smaller than 2^24 ticks, such as a 37 s UTC to TAI
       correction, is never corrected, so deadlines land 37 s away or in the
       past.
     - High
     - The time map also re-anchors, and counts a timestamp jump, when the
       mapped time differs from the arrival time by more than MAP_LIMIT in
       either direction.
     - Top level: timestamp_step_corrected_by_map_limit. Time map testbench: MAP_LIMIT boundaries
   * - S4
     - Each recovered packet leaves one stale entry in the playout timer
       queue, so the entries accumulate past its 1,024 places and the queue
       overflows.
     - High
     - The playout timer, the regulator timer and the EDD queue each hold
       one leaf per flow. Re-arming overwrites the leaf, so no stale entry
       exists.
     - Top level: many_recovered_gaps
   * - S5
     - A leg that lags by N or more forms a resync run of late packets and
       takes over a healthy flow, so packets are sent twice.
     - High
     - A run of late candidates with the current SSRC resyncs only when the
       other leg has delivered no in-window packet for LEG_HOLDOFF. Runs of
       too-far candidates (ext - H >= N, see U1) and of a new SSRC resync as
       before.
     - Top level: lagging_leg_does_not_take_over. Merge testbench: lagging_leg_case5
   * - S6
     - The FREE of a DRAM write error moves B past packets that are still
       due, so the lagging leg's copies of them are dropped as late.
     - Medium
     - An errored write discarded at or above the play pointer sends its
       FREE without advancing B. Only egress FREEs advance B (see T3).
     - Merge testbench: free_without_advance_case6. Playout testbench: errored write freed without advance
   * - T1
     - 128-byte frames on both legs at 82.2 Mpps over eight flows of unequal
       shares. A flow gets one packet per credit round trip through the
       playout, about 24 cycles, while its share needs one in 20, so the
       port carries 77.0 Mpps.
     - High
     - The regulator buffer has two places per flow and the playout holds
       one credit per free place, so the next packet waits in the shaper
       before its predecessor departs. The port carries 82.2 Mpps.
     - Top level: line_rate_128_byte_frames. Playout testbench:
       test_playout_credits. Shaper testbench: test_shaper_places
   * - T2
     - With two credits, a packet stored within an evaluation's latency
       after the release of a later, overdue packet is released or
       discarded depending on the order of the two in the playout pipeline.
     - Medium
     - The datasheet states both outcomes. The packet's own deadline has
       passed in both.
     - Top level: stored_after_overdue_release (both outcomes reached)
   * - T3
     - N = 4, packet 10 waits for G in the regulator, 12 is released past a
       skipped 11, the late copy of 11 is discarded and B becomes 12. Packet
       14 maps to the slot of 10 and is dropped as an overrun.
     - Low
     - Only egress FREEs advance B. While 10 waits, B stays at 10, so 14 is
       outside the window and dropped as too far, and the lagging leg's copy
       of 14 is accepted once 10 has departed.
     - Merge testbench: discard_holds_base_t3. Top level:
       held_packet_ring_of_4, held_packet_ring_of_16. Slot lifecycle model
       (make model)
   * - T4
     - REG_PLACES set to 3 or 1 makes the regulator's one-bit place index
       and two-bit counts overwrite or overrun a place.
     - Low
     - The regulator refuses to elaborate with any other value than 2.
     - Elaboration (make lint)
   * - T5
     - The datasheet and the reference model still describe one place and
       one credit, so the specification decides against the design in the
       gap-fill case of finding T2.
     - High
     - The datasheet and the reference model describe two places and two
       credits, and the top-level scoreboard no longer tolerates early
       releases.
     - Top level: test_merge_cases, test_datapath, stored_after_overdue_release
   * - U1
     - N = 16, K = 2. 100 waits in the regulator with B = 100 and H = 113,
       101 is skipped and 102 released. Leg A's 116 and 117 are too far,
       form a resync run and resync the flow, so the lagging leg's 114 and
       115 map onto 112 and 113 and are dropped as duplicates without a
       sender restart.
     - Medium
     - A too-far packet is a resync candidate only when ext - H >= N.
       Section 4.3 gives the rule for choosing N.
     - Merge testbench: held_base_no_resync. Top level:
       held_packet_ring_of_16
   * - U2
     - N = 4, K = 2. 10 to 12 are lost on both legs and the write of 13
       fails. Nothing reaches the playout, so P and B stay at 10, and every
       resync maps its packet to H + K, outside the window. The flow sends
       nothing until it is disabled and enabled.
     - Medium
     - A resync whose packet lands beyond the window restarts a flow that
       holds no claimed slot: B = H = ext, and the packet is written
       flagged START, so the playout moves P to it. A flow that holds no
       slot has nothing on its way, so B = P and nothing below the new B is
       due. A flow that still holds a slot keeps the resync standing.
     - Merge testbench: restart_empty_flow_u2, restart_after_held_slot,
       restart_back_to_back, restart_by_late_run. Playout testbench:
       test_restart_moves_p. Top level: empty_flow_restarts_at_resync,
       resync_stands_while_a_packet_is_held. Both protocol models
   * - U3
     - N = 4. 11 is accepted on the lagging leg and its write is delayed,
       11 is skipped and 10 and 12 are read, so B = 13. 15 is inside the
       window but finds slot 3 still claimed by 11 and is dropped as an
       overrun, which the delivery guarantee did not except.
     - Medium
     - The delivery guarantee excepts a slot still claimed by a packet
       below B whose discard is on the way.
     - Slot lifecycle model (make model)
   * - U4
     - N = 4, RESYNC_K = 5. Each resync maps its packet to H + 5, still too
       far, and the flow resyncs again after every five packets.
     - Low
     - The run length is min(max(RESYNC_K, 1), N).
     - Merge testbench: run_length_at_most_ring
   * - U5
     - 101 is discarded below P while B is still 100, and a reordered copy
       of 101 on the other leg is accepted and discarded again.
     - Low
     - Nothing is sent twice. The datasheet states that FC_DISCARDED can
       count one number twice.
     - Specification only
   * - V1
     - N = 4, K = 2, the U2 case with the failed write of 13 answered 200,
       350 or 500 ns later. The slot of 13 returns only when the write
       response reaches the merge, so the flow restarts at 18, 21 or 24 and
       FC_RESYNC and FLC_TOO_FAR depend on the memory latency, which the
       datasheet did not say.
     - Medium
     - The datasheet states that the restart comes at the first such resync
       after the last FREE is applied, and that which packet that is
       depends on the memory latency (Section 16). A claim or FREE still in
       the merge pipeline counts as a held slot.
     - Merge testbench: restart_held_by_free_in_flight,
       restart_held_by_claim_in_flight. The top-level tests space their
       packets so the outcome does not depend on latency. Not run at several
       memory latencies.
   * - V2
     - The U2 case drops 14, 15 and 16 as too far before the candidates,
       three packets, where the limitation said at most N − K = 2.
     - Low
     - The limitation gives H − B, from N − K to N − 1, for a stream that
       keeps its SSRC.
     - Merge testbench: restart_empty_flow_u2. Top level:
       empty_flow_restarts_at_resync
   * - V3
     - Section 9.6 said that only FREEs move B after START and that P moves
       only by release or skip, and the restart breaks both. P jumps from 10
       to 15 without FC_SKIPPED.
     - Low
     - Sections 9.6 and 11.2 name the restart, state that B runs ahead of P
       until the START write is stored, and that a START write counts no
       skip.
     - Playout testbench: test_restart_moves_p. Model test of the U2 case
   * - V4
     - The START write of a restart fails. It sets P but is not mapped, so
       the next packet is mapped against the old stream's anchor and
       normally counts FC_TS_JUMP.
     - Low
     - Stated as a limitation. A failed RESYNC write behaved the same way
       before the change.
     - Specification only
   * - V5
     - The datasheet did not say whether row 8 applies to the restart packet.
       Without the update of Tw, a lagging leg's old packet could pass the
       LEG_HOLDOFF test just after a restart and resync back.
     - Low
     - The restart packet is decided at row 8 against the new B (Tw, the
       run of its leg) and checked against HL.
     - The RTL, the model and the merge reference apply row 8. No test of
       the LEG_HOLDOFF sequence
   * - V6
     - The restart drops the lagging leg's copies of the K − 1 run packets
       before it as late, which finding 2 keeps for a normal resync.
     - Low
     - No fix. Keeping them needs a second pointer value carried to the
       playout with the START write. Stated as a limitation.
     - Specification only
   * - V7
     - A resync that stands while a packet is held can be followed by the
       new stream coming into the window once B moves, with the numbers
       between skipped, which the limitation did not name.
     - Low
     - The limitation names both outcomes.
     - Specification only
   * - V8
     - N = 4, K = 2, the legs carry alternate numbers and 10 to 13 fail.
       No leg carries two consecutive numbers, so no resync happens and the
       flow sends nothing.
     - Low
     - Stated as a limitation. The flow resumes once one leg carries K
       consecutive numbers, so it is not a hang of the block, and
       RESYNC_K = 1 avoids it.
     - Specification only
   * - W1
     - A 1.5 µs awready stall at 128-byte line rate on both legs dropped one
       or two frames per leg. The 256-beat leg buffer holds 1.52 µs of
       frames, and the frames already in the pipeline when the stall begins
       hold part of it.
     - Medium
     - The leg buffer holds 512 beats and the descriptor queue 256 entries.
     - Top level: awready_stall_copies, awready_stall_new_packets
   * - X1
     - The stall tests ran only 128-byte frames, whose peak need of about 262
       beats any buffer of that size meets, so they could not show the added
       margin. The worst size is a 147-byte frame (three beats, about 347
       beats per leg under a 1.5 µs stall), and 2,048-byte datagrams need
       352.
     - Medium
     - Stall tests at 147-byte frames and 2,048-byte datagrams.
     - Top level: awready_stall_three_beat_datagrams,
       awready_stall_largest_datagrams
   * - X2
     - The architecture said the buffer covers about 3 µs, which holds only
       at 128-byte frames.
     - Low
     - About 2.2 µs for frames of 128 bytes and up.
     - Specification only
   * - X3
     - The datasheet named neither the stalled channel nor the time between
       stalls. A wready stall was not tested, and a second 1.5 µs stall
       10 µs after the first drops frames at 147-byte frames.
     - Low
     - Section 18 names awready, wready and held responses, and gives the
       computed recovery time of about 22 µs.
     - Top level: wready_stall_new_packets. Back-to-back stalls are not
       tested
   * - X4
     - The lookup testbench set an 8-bit buffer pointer, so bit 8 never
       passed through it.
     - Low
     - Pointers of 9 bits.
     - Lookup testbench
   * - Y1
     - Packets of flows 9, 4, 7 and 1, released in that order with one
       release time 40 ns ahead, entered the scheduler as 9, 1, 4, 7, and
       300 ns ahead as 1, 4, 7, 9: the near register goes before the timer
       queue, which takes the lowest flow among equal eligible times. The
       datasheet did not state the entry order of packets released at the
       same time, and with equal due dates that order decides which leaves
       first. The top-level order check assumed flow order.
     - Low
     - Section 12.3 states the rule: packets enter in the order of the
       regulator's tests, so packets eligible at their RELEASE test enter in
       RELEASE order, and the order of waiting packets, like the order of the
       playout's releases of packets due together, is free.
     - Shaper cycle testbench: same_release_time, equal_due_dates. Top level:
       equal due dates of packets released together are counted, not
       compared (test_scheduling, test_full_scale)
   * - Z1
     - 124-byte frames on one leg at exactly the port's rate (84.46 Mpps),
       three flows of 36, 32 and 32 % with about three packets of a flow due
       together. A flow's next packet could leave no sooner than 15 cycles
       after its previous one (departure test 4 cycles after the
       extraction, 11 cycles through the EDD queue), against a port slot of
       5.68 cycles. When the packet due next belonged to a flow inside that
       loop and no other flow had a packet in the scheduler, the slot went
       unused, and at a load equal to the port rate the port never made it
       up: 9,133 of 10,000 packets left, the rest dropped as too far.
     - High
     - Two bypass registers beside the EDD queue. An entry takes a free
       register, which is ordered against the queue's root by the same key
       and can leave two cycles after the entry, once now reaches G + λ.
       A flow's two buffered packets leave in successive port slots.
     - Top level: test_port_lag (all three cases), line_rate_128_byte_frames.
       Shaper cycle testbench: buffered_pair_spacing, registers_full,
       bypass_due_against_root
   * - Z2
     - A class I flow paced by RATE_X enters from the near register at G
       and takes a register, where it waits for G + λ, about ten cycles. As
       the first candidate it held back every extraction, so the port lost
       a slot for each of its packets.
     - High
     - A register packet whose hold has not ended is no candidate and holds
       back neither the root nor the other register.
     - Shaper cycle testbench: held_register_passed
   * - Z3
     - An entry that finds both registers full goes into the queue and is
       not compared for ten cycles. A later entry into a freed register
       could leave before it, although it is of class I or due earlier.
     - High
     - A register packet is no candidate before q + 11, where q is the last
       cycle before its entry in which a packet entered the queue.
     - Shaper cycle testbench: register_waits_for_queue
   * - Z4
     - The order between registers and root was registered a cycle ahead,
       so an extraction waited a cycle whenever the root changed while a
       register held a packet. Extractions with 64 flows backlogged fell
       from one in 4 cycles to one in 4.97, and a pacer start in such a
       cycle lost up to 2 ns of the port.
     - Medium
     - The queue shows its next root a cycle ahead, and registers are
       ordered against it. Only a packet in its first cycle in a register
       is ordered against the previous root, and an extraction waits in
       that cycle if the root changed.
     - Shaper testbench: extraction_rate. Shaper cycle testbench:
       register_entry_guard, root_change. Priority queue testbench: next
       root against the root of the next cycle
   * - Z5
     - The plan's queue text said that one update can start in every
       four-cycle window, which would not fit entries in consecutive cycles.
     - Low
     - No change. The queue takes an update in every cycle, and Section
       12.5 gives the timing that the cycle testbench checks.
     - Shaper cycle testbench (random cases)
   * - Z6
     - The hold compared ``now`` of the previous cycle with G + λ, so a
       lone flow whose peak interval is 11 or 12 ns left its buffered pair
       seven cycles apart, not six, and lost port time.
     - Medium
     - The hold ends when ``now`` of the cycle reaches G + λ, compared a
       cycle ahead against now + 0, 2 and 3 ns.
     - Shaper cycle testbench: bypass_exact_hold
   * - Z7
     - A RELEASE tested between a flow's extraction and the writing of its
       new G could enter with the old G and leave too early for GCRA(X, 0).
     - Medium
     - No change. Section 12.1 already tests such a RELEASE at the
       departure's own test with the new G, and Section 12.3 now says that
       G is the flow's G after its previous departure.
     - Shaper cycle testbench: release_after_departure
   * - Z8
     - Stated figures disagreed: a second packet up to 0.7 ns late against
       the port (1.2 ns with a step of 3 ns), and a root shown in e + 10 that
       Section 12.5 makes extractable only from e + 11. With TAU = 0 or
       X = T, due = G + λ, so a packet leaves a few ns after its due date
       on either path and counts as overdue.
     - Low
     - The figures and the candidate table were corrected (a root is held
       in its first cycle). The overdue count of such flows is listed as a
       limitation.
     - Specification only
