=======================
PTP core design review
=======================

The architecture of the PTP core was reviewed before design work began,
from the requirements and the architecture alone. Concrete cases were worked
through it step by step, among them operations that meet on the same state,
errors, resets in mid-operation and changes of mode, and its budgets were
recomputed. Rows P1 to P10 come from that review. Rows Q1 to Q8 come from a
second review of the architecture as built, whose changes from the first
plan are described in the PTP core architecture. Row Q9 is a fault of the
matcher as built that was found later, when the read cycles of the counters
were derived from the RTL. Rows R1 to R7 come from a separate review of its
fix, made from the requirements, the changed architecture and the change
itself. Each fault below was shown with a failing case, and the
architecture was changed or, where the hardware already behaved soundly, its
rule was stated. The fixes are specified in the PTP core interface
specification. The last column names the tests and proofs that cover each
finding.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 34 12

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - First lock at +100 ppm with a 1 µs path and a Delay_Req 30 ms after
       its Sync. The PI waited for the delay filter, but the drift made every
       delay sample about −0.5 µs, so all were rejected, the offset grew by
       6.25 µs per Sync and the clock stepped every few samples without end.
       At −100 ppm the filter loaded 1.5 µs high and the clock locked 1.5 µs
       off.
     - High
     - The PI runs from the first sample after a step, with a configured
       initial delay until the filter loads. Negative delay samples are
       clamped to zero outside LOCKED.
     - Servo testbench: lock_plus_100ppm, lock_minus_100ppm,
       late_delay_req_paths. Top level: test_lock_plus_100_ppm,
       test_lock_minus_100_ppm_two_step
   * - P2
     - After the first step the ToD lies one path delay behind. At the
       largest clamp (2^-8 ns per cycle) slewing 1 µs takes 256,000 cycles,
       so the whole-core lock target could not be met in a simulation of CI
       length, and the default gains for 1/16 s are 5,000 times too weak at
       a compressed Sync interval.
     - High
     - The first offset formed with the filter is stepped out when it
       exceeds the lock threshold. The whole-core target states its
       compressed Sync interval (2,048 cycles) and gains scaled for it.
     - Top level: test_lock_plus_100_ppm, test_lock_minus_100_ppm_two_step,
       test_lock_nominal_increment_off
   * - P3
     - Locked to grandmaster A, the parent changes to B, 37 s away, with
       steps in lock disabled. Every sample is far, far samples could step
       only in UNLOCKED, and no transition led back there, so the clock
       stayed 37 s off while it reported LOCKING. The old delay filter also
       rejected the new path as outliers.
     - High
     - A far sample, or eight offsets in a row beyond the step threshold,
       returns the servo to UNLOCKED. A write of the slave port, the domain
       or a port identity clears the matcher and the filter.
     - Servo testbench: parent_seconds_away, master_jumps_seconds,
       parent_longer_path. Top level: test_p3_parent_seconds_away,
       test_p3_parent_longer_path
   * - P4
     - The servo takes a sample with an offset of +0.6 s in cycle 1000,
       software sets the ToD in cycle 1004, and the servo's step lands in
       cycle 1008 and leaves the ToD 0.6 s wrong. Likewise a late PI result
       overwrote a frequency word that software wrote after DISABLED.
     - Medium
     - Each servo step and frequency update carries the epoch of its sample
       and is applied only if that epoch is current and the servo is
       enabled.
     - Servo testbench: software_set_during_step, disable_during_update. Clock
       testbench: test_servo_results,
       test_software_and_servo_step_in_one_cycle. Top level:
       test_p4_software_set_with_sample_in_servo,
       test_p4_disable_with_update_in_flight. Proof: sps_ptp_servo (no
       result applied after an epoch change)
   * - P5
     - The core is reset alone with a four-beat frame in flight. Beats 0 and
       1 left, beat 2 was lost, and after release beat 3 passed as a new
       frame, so the MAC sent a spliced frame with a valid FCS, and could
       even have rewritten bytes of it as a one-step Sync.
     - Medium
     - After reset the transmit path drops its input up to the first
       ``tlast`` and first sends one abort beat (``tlast`` and ``tuser``
       high). The receive tap ignores beats up to the first ``tlast``.
     - Port testbenches: test_reset_mid_frame (transmit),
       test_reset_first_frame (receive). Top level:
       reset_mid_frame_every_port
   * - P6
     - A system time kept in 48.16 adds 136,533 units per cycle for
       2.0833333 ns and runs 2.4 ppm slow against the ToD, 0.21 s per day,
       and frequency changes under 7.3 ppm never reach it.
     - Medium
     - The system time is kept with 32 fraction bits, and the output is its
       truncation.
     - Clock testbench: test_reset_and_increment, test_random_steps_and_writes,
       against an exact cycle reference. Clock proof, property
       a_clock_sys_advance
   * - P7
     - The integer part of the system time wraps after 2^48 ns (78 hours),
       so a non-decreasing property fails at the wrap and an unbounded proof
       finds it. A holdover timeout that straddles the wrap fired at once or
       never.
     - Medium
     - The property is an advance by the increment modulo 2^64, and the
       holdover timeout is a modular difference.
     - Clock testbench: test_system_time_wrap. Servo testbench:
       holdover_across_wrap. Clock proof, property a_clock_sys_advance
   * - P8
     - A rollover decided one cycle ahead breaks after a step. With
       ns(c) = 5 × 10^8, a step lands ns(c + 1) = 999,999,999, and ns(c + 2)
       exceeds 10^9, which drops the PPS edge and a second.
     - Medium
     - Steps are normalized to a nanosecond part in [0, 10^9). The cycle
       that applies a step adds the increment and the step together and
       decides the rollover from its own sums.
     - Clock testbench: test_rollover_with_steps,
       test_random_steps_and_writes. Clock proof, property a_clock_ns_below_second
   * - P9
     - Latency corrections in the 48.16 format of the correction field can
       reach 1.4 × 10^14 ns, and adding one to a timestamp in seconds and
       nanoseconds then needs a divide.
     - Medium
     - Latency corrections are signed 24.16, so one carry into the seconds
       suffices.
     - Port testbenches: test_corrections_at_second (receive and transmit).
       Clock testbench: test_external_events
   * - P10
     - A period of 1001/30000 s with a 32-bit fraction of a nanosecond is
       not exact, because 2/3 × 2^32 is not whole, so the periodic output
       drifts by 7.8 × 10^-11 ns per period.
     - Low
     - The period is whole nanoseconds plus num/den with an exact remainder
       accumulator.
     - Clock testbench: test_perout_frame_period, test_perout_fraction
   * - Q1
     - The servo is LOCKED with a last offset of +10 ns, so the clock runs
       at W = i − 1,002 at the default gains. The holdover timeout is first
       met in cycle c, and software issues a STEP with command cycle c + 2.
       The update f = i reaches the clock in c + 4 with the epoch E(c + 4),
       but it is judged against E(c + 7), which counts the STEP, so it is
       dropped as RESULT_STALE. The servo stays in HOLDOVER and SERVO_FREQ
       shows i, while the clock keeps i − 1,002 (112 ppb, about 0.4 ms per
       hour) for the whole holdover, which breaks the holdover target. A SET
       or STEP with command cycle c + 1 or c + 3 does the same, although the
       update carries no phase.
     - Medium
     - The servo sends f = i again in every cycle in which it is HOLDOVER
       and idle and the epoch has changed, so after the last SET or STEP the
       clock holds W = i (Section 12.7).
     - Servo testbench: holdover_refresh_after_step. The clock's drop of the
       first update needs the clock's command latency, so no unit test shows
       it
   * - Q2
     - Software moves the parent from A (path 0.3 µs) to B (path 2.5 µs, in
       time with A) and writes PARENT_PORT last, with command cycle k. A
       Delay_Resp from A leaves the slave port in k − 1 and is matched under
       the old configuration in k. Its delay sample leaves the matcher in
       k + 9, after the clear reached the servo in k + 1, so the cleared
       filter loads 0.3 µs from it. B's first sync sample then gives an
       offset of 2.2 µs, which is stepped out and leaves the ToD 2.2 µs
       behind B. B's delay samples of 2.5 µs are outliers until eight have
       been rejected, so with Delay_Req at half the Sync rate the servo
       reports LOCKED 2.2 µs off before the filter reloads, and then slews
       the error that the step on the first filtered offset was meant to
       remove. Every message that leaves the port in k − 9 to k − 1 gives a
       sample that outlives the clear in this way.
     - Medium
     - A clear discards every pair in the matcher's pipeline. No sample of a
       message that reached the matcher before the clear leaves it, and such
       pairs are not counted as samples (Section 11.1).
     - Matcher testbench: clear_discards_pipeline. Matcher proof, properties
       a_match_sync_pair and a_match_sync_given with the clear
   * - Q3
     - The holdover timeout is first met in cycle c. HOLDOVER starts only in
       c + 4, but the servo counts as idle in c + 1 to c + 3, and the
       datasheet gives the outcome only for a take in c. A sync sample
       taken in c + 1 is processed as LOCKED, so it does not return the
       servo to LOCKING, and its PI update reaches the clock in c + 12,
       after f = i in c + 4. If the HOLDOVER of c + 4 stands, the servo
       holds W = sat(i − p) in HOLDOVER. A disable in c + 2 likewise leaves
       HOLDOVER shown with ENABLE clear, and after a clear in c + 2 the new
       parent's first sample moves the servo from HOLDOVER to LOCKING, which
       skips the step on the first filtered offset.
     - Low
     - Closed by a stated rule, because the servo already behaves this way.
       The check of cycle h uses S(h − 3) and runs only while the servo is
       idle, so a sample taken in c to c + 2 keeps its state and a sample
       taken in c + 3 follows HOLDOVER (Sections 12.7 and 13).
     - Servo testbench: holdover_take_near_timeout
   * - Q4
     - A sample is taken in cycle t, so its frequency update reaches the
       clock in t + 11. Software clears SERVO_CTRL.ENABLE with command cycle
       t + 2, writes FREQ with command cycle t + 5, which is accepted, and
       sets ENABLE with command cycle t + 8. In t + 11 the update carries
       the current epoch and ENABLE is set, so the rule for results at the
       clock applies it and the word that software wrote is lost. The rules
       for clear, enable and disable say instead that the results of a
       sample that finishes after ENABLE was cleared are dropped, and that
       the enable loads i with the word that software wrote. This is the
       late PI result of P4, let through by the re-enable.
     - Low
     - The servo withholds the results of a sample when ENABLE is clear in
       any cycle of its processing before they are due, even if ENABLE is
       set again (Section 12.8).
     - Servo testbench: reenable_during_processing, disable_during_update.
       Servo proof, property a_servo_result_valids
   * - Q5
     - Software writes PEROUT_CTRL with ARM set and command cycle k − 1, so
       ARMED is set from k + 1, and a servo step reaches the clock in k. The
       step disarms the output, so nothing fires from k + 2, but it sets
       PEROUT_DISARMED only when the output was armed, and ARMED is still
       clear in k. Read literally, the output ends disarmed without
       PEROUT_DISARMED, and software that waits for PEROUT_FIRED or
       PEROUT_DISARMED waits without end. The rule that an ARM wins covers
       only an ARM in the same command cycle, so this outcome is not given.
     - Low
     - Closed by a stated rule, because the clock already sets
       PEROUT_DISARMED for an output that is still being armed. The rule
       names an ARM of the previous command cycle (Section 7.6).
     - Clock testbench: test_perout_disarmed_while_arming
   * - Q6
     - A sample with an offset of +1 µs is taken in cycle t, and software
       lowers SERVO_KP from 25,655 to 2,566 with command cycle t + 5, as
       software does to narrow the loop once it is LOCKED. The datasheet
       gives no cycle at which a sample reads the gains, the shift, the
       thresholds, LOCK_COUNT, INITIAL_DELAY or FREQ_MAX, and a register
       write acts in its command cycle. The proportional term is 100,214
       with the old gain and 10,023 with the new one, and neither if the
       registered copies change between the four partial products, so the
       model cannot match the frequency word sample for sample.
     - Low
     - The servo latches its configuration in the take cycle, and a sample
       uses the values of that cycle throughout its processing
       (Section 12.2).
     - Servo testbench: configuration_at_take
   * - Q7
     - The servo is LOCKED, and software writes SERVO_CTRL with ENABLE and
       STEP_IN_LOCK set to allow steps in lock. The datasheet says that
       setting ENABLE sets the state UNLOCKED, clears the filter and loads
       i with W. If a write of 1 over 1 counts as setting ENABLE, the servo
       drops to UNLOCKED, loses its filter and moves i to sat(i − p), and if
       only a change from 0 counts, nothing happens. The two readings give
       a different state, filter and integral, and the datasheet does not
       choose.
     - Low
     - Closed by a stated rule, because ENABLE acts as a level. Setting
       ENABLE means a change from 0 to 1, and a write of 1 over 1 has no
       effect (Section 12.8).
     - Servo testbench: enable_written_over_enable
   * - Q8
     - ToD(c − 1) is s seconds and 999,999,999.0 ns, and a servo step of
       −1 ns is applied in cycle c − 1, so ToD(c) is s + 1 seconds and
       0.083 ns. The increment crosses the second, and the step alone would
       not, but the PPS rule makes no edge whenever a step was applied in
       c − 1, so second s + 1 gets no PPS pulse. The stated intent is that
       only a SET or STEP that crosses a second makes no edge.
     - Low
     - The PPS edge is made when the increment alone carries
       ToD(c − 1) + step into a new second, which is when the ns and fraction
       of ToD(c) are below inc(c − 1). A SET makes no edge (Section 7.5).
     - Clock testbench: test_pps_after_small_steps, test_pps,
       test_rollover_with_steps, with the PPS properties of the clock's
       assertions
   * - Q9
     - Software issues SET or STEP commands three cycles apart while the
       parent's one-beat Syncs arrive on the slave port's receive tap and
       its one-beat Delay_Reqs leave on the transmit path in every cycle.
       Two stale messages then reach the matcher in every cycle. The matcher
       sent one STALE_EPOCH pulse per cycle and kept the second count in a
       4-bit backlog, which grew by one per cycle, passed 15 after 15 such
       cycles and wrapped, so 16 counts were lost and the backlog's
       assertion fired.
     - Medium
     - The matcher sends the number of stale drops of the cycle, 0 to 2,
       and a core counter adds up to two events in one cycle, saturating on
       the carry of its adder. Both stale messages of a cycle are included
       from the same read cycle (Sections 11.2 and 13).
     - Matcher testbench: stale_pairs_in_a_row (stops at the backlog's
       assertion after 15 cycles on the previous RTL), stale_in_both_directions,
       with drops judged on arrival checked in their exact cycle. Register
       testbench: test_stale_count_of_two. Top level:
       test_ptp_top_counter_reads
   * - R1
     - The fix moved the lines of the matcher, and the mutant table still
       named the old lines. The proof that mutant M56 is equivalent applies
       its fault at the named line only, so it stopped with the old text not
       found and ``make mutants`` failed.
     - Medium
     - The matcher's rows and M47 name their new lines.
     - ``make mutants``
   * - R2
     - The line of mutant M49 (the increment of the counter) is gone. The
       table's rule is that such a row fails until it leaves the table, and
       that later draws only add rows.
     - Low
     - Kept as a stated exception. M49 now applies the same fault, a
       subtraction for the addition, to the adder that replaced its line. A
       row removed and drawn again would take the identifier of the last row,
       because identifiers follow the table's length.
     - ``make mutants`` (M49 killed by the register testbench)
   * - R3
     - The counters' next-count function is left out of line and branch
       coverage. Two events that carry into saturation (0xFFFFFFFE + 2) are
       reached only by one directed test, and no cover point would show its
       loss.
     - Low
     - Cover point c_counters_two_carry, and the exclusion names the test
       that reaches the case.
     - Register testbench: test_stale_count_of_two, with ``make coverage``
   * - R4
     - The read cycles of Section 13 for the port and matcher counters were
       measured by probes outside the test suite. No test reads at R = X − 1
       and R = X.
     - Low
     - A top-level test reads each class of counter one cycle before and in
       the cycle given, and runs a long burst of stale pairs.
     - Top level: test_ptp_top_counter_reads
   * - R5
     - The row of Section 13 that gives a = b + 4 and a = t + 4 cited
       Section 11.1 alone, which does not say when a message leaves its
       port.
     - Low
     - The row cites Sections 8.3, 9.4 and 11.1.
     - Document only
   * - R6
     - The fault fixed by this change had no row in this review.
     - Low
     - Row Q9.
     - Document only
   * - R7
     - The README's rows of the second simulator's unit testbenches, the
       cover points and the synthesis named figures of the previous
       revision.
     - Low
     - Measured again on this revision, or marked as measured on the
       previous one.
     - README Section 4
