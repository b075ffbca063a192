======================
PTP core architecture
======================

1 Structure
===========

``sps_ptp_top`` is built from the units below. The ports stamp frames with
the time that the clock hands them every cycle, the records unit queues the
stamps for software, and the matcher and the servo close the loop from the
slave port back to the clock. The behavior at the ports and registers is
specified in the PTP core interface specification, and this document
describes how the units produce it.

The block diagram below shows the units and the signals between them.

::

   rx[p] --> rx_port[p] ---- record ---------------> records ---> record RAM ---> regs <==> AXI4-Lite
                 |                                      ^   ^        (256)         |   |
                 +---- Sync, Follow_Up, Delay_Resp --+  |   |                      |   +--> irq_o
                       (slave port only)             |  |   |  ext records         |
   tx_in[p] --> tx_port[p] --> tx_out[p]             |  |   +----------------+     | commands,
                 |  (2 stages)                       v  |                    |     | configuration
                 +---- record --------------------------+                    |     v
                 +---- Delay_Req (slave port) ---> match --> sample --> servo --> step, freq --> clock
                                                                                                |
   ext_event_i --> sps_sync ----------------------------------------------------------------> clock
                                                                                                |
        time of the next cycle to every port, epoch to match and servo, sys time to servo <-----+
        pps_o, perout_o, ptp_time_o, ptp_step_o, sys_time_o <------------------------------------+

The units are modules with the prefix ``sps_ptp_``. No unit writes the state
of another. The units and the state that each owns are listed below.

========= =================================================== ==============================
Unit      Function                                            Owns
========= =================================================== ==============================
clock     ToD, system time, effective increment, steps,       ToD, system time, epoch,
          writes and the epoch, snapshot, PPS, periodic       frequency word, periodic
          output, external event stamps                       target and remainder
rx_port   Parses one receive tap, stamps event messages,      Parser state, frame fields
          sends records and the slave port's messages
tx_port   Inline transmit pipeline, stamps event messages,    Pipeline stages, frame fields
          inserts one-step times, sends records and the
          slave port's Delay_Req
records   Source queues, round-robin arbiter, record queue    Source queues, record RAM
match     Pairs Sync with Follow_Up and Delay_Req with        Waiting Sync, last sync
          Delay_Resp, forms samples                           sample, waiting Delay_Req
servo     Delay filter, offset, steps, PI, lock states,       Servo state, filter, integral,
          holdover                                            waiting sample
regs      AXI4-Lite slave, configuration, clock commands,     Registers, counters, status,
          record readout, counters, interrupt                 record latch
========= =================================================== ==============================

The top instantiates P receive ports, P transmit ports and one of each
other unit, releases the reset through the reset synchronizer wrapper and
passes ``ext_event_i`` through the two-flop synchronizer wrapper. It routes
the messages of the port in SLAVE_PORT to the matcher, so the matcher sees
one receive message and one Delay_Req per cycle at most.

2 Signals between units
=======================

The signals between units are listed below. Every transfer is a one-cycle
valid pulse, always accepted, because no unit can stall a port.

================= ==================== ========================== ==========================
Signal            Type                 From, to                   Rate
================= ==================== ========================== ==========================
Time of the next  ptp_time_t           clock to every port        Every cycle
cycle
Time and epoch    ptp_time_t           clock to match, servo,     Every cycle
                                       regs
System time       80 or 64 bits        clock to servo, regs       Every cycle
Record            ptp_record_t         ports and clock to         At most one per source
                                       records                    per frame or event
Message           ptp_msg_t            slave rx_port and tx_port  At most one of each per
                                       to match                   cycle
Sample            ptp_sample_t         match to servo             At most one per cycle
Step, frequency   ptp_step_t,          servo to clock             At most one of each per
                  ptp_freq_t                                      sample
Clock command     ptp_clock_cmd_t      regs to clock              One per CLOCK_CMD write
Clear             pulse                regs to match and servo    One per identity write
Record head, pop  ptp_record_t         records to regs            One pop per word 0 read
Configuration     cfg structs          regs to every unit         Levels
Counter events    pulse structs, and a every unit to regs         Every cycle
                  2-bit stale count
================= ==================== ========================== ==========================

3 Clock
=======

The clock keeps the ToD one cycle ahead. Its count register holds the time
of the next cycle, which it sends to the ports, and a second register holds
the time of the current cycle. A port adds its own latency correction to the
time of the next cycle and registers the sum, so it holds the corrected time
of the current cycle without a long adder in the path of its stamp.

A command passes three registered stages before it shows in the ToD. The
acceptance stage checks the epoch of a servo result against the epoch that
counts every SET and STEP already accepted, including those still on their
way, and gives software precedence. The addend stage adds the step to the
increment and normalizes the sum to nanoseconds below 10^9, or takes the set
value alone. The count stage adds the addend to the ToD. A ToD update at
480 MHz cannot add the fraction, add the nanoseconds and compare the result
with 10^9 in series, so each ns adder forms the sums with and without the
rollover and for either carry out of the fraction side by side, and the
carry and the compare only select. Both stages decide the rollover from
their own sums, so a step next to a second never leaves the nanoseconds at
10^9 or above, which a rollover decided a cycle ahead would.

The system time is kept with 32 fraction bits and adds the same registered
increment. The frequency word is stored as written and clamped on its way
into the registered increment, so a change of FREQ_MAX acts on it. The
periodic output keeps its target, the following target and the remainder of
the num/den fraction, and compares the target with the time of the next
cycle, so the edge is registered in the cycle of the match. A SET or STEP on
its way holds the comparison off until the ToD shows it.

4 Ports
=======

4.1 Parser
----------

Every field that the core uses lies in the first two beats, so the parser
captures the first beat from byte 12 on and the first 36 bytes of the
second, with the stamp and the port configuration of the first beat. It
decides nothing until the last beat, when the MAC error flag and the frame
length are known. The stage after the last beat selects the header
positions, with and without a VLAN tag, and forms the IPv4 header sum at
both positions, so the tag test is not in series with the sum. The next
stage checks the lengths and gives one verdict, and the results leave three
cycles after the last beat. A frame longer than two beats leaves the
capture registers idle until its last beat, so one frame of state is
enough. The receive port and the transmit port use the same parser, the
transmit port without the length and checksum checks.

4.2 Stamps
----------

Each port adds its latency correction to the time of the next cycle in two
halves of 24 bits. The low half and the three candidates of the high half
(plain, plus one second and less one second) are registered in the cycle
before, and the stamp of the current cycle is a select after one 24-bit
add. A correction below 2^23 ns in magnitude needs one carry or borrow of a
second at most.

4.3 Transmit port
-----------------

The transmit path is an output register, a middle stage and a skid
register. Its input ``tready`` is the MAC's ``tready`` of the cycle before,
which keeps the long ``tready`` path out of the port logic's timing, and the
skid register holds the one beat that arrives in the cycle after a stall
begins. The one-step decision is made on the first beat in the middle
stage, so the UDP checksum is cleared as that beat moves into the output
register. The egress time is latched when the first beat is taken at the
output, at or before the cycle in which the second beat moves into the
output register, and the second beat takes the originTimestamp as it moves.
Nothing of the first beat depends on the egress time, so its data stays
stable while it waits for ``tready``. The parser of the transmit port taps
the transfers at the output, so the records see the frame as it left.

After reset the output register starts with the abort beat and the input
drops beats up to the first ``tlast``.

5 Records
=========

Each source has a queue of four records in flops, so that an event message
on every port in one cycle is kept. A round-robin arbiter moves one record
per cycle from the source queues through a staging register into the record
queue, a 1R1W RAM of 256 records behind the RAM wrapper. The RAM's read
register holds the head of the queue, and a read of record word 0 copies the
head into the latch in the registers and pops it in the next cycle, before
another read can arrive. The other seven words are read from the latch, so
one record is read without a lock.

6 Matcher and servo
===================

The top registers the messages of the slave port, and the matcher's
configuration and clear with them, so a change of slave port falls exactly
between the messages of the old port and those of the new one. The matcher
pairs messages in its input stage and passes each completed pair down one
in-order pipeline of seven stages. The pipeline forms each difference of
PTP times as signed seconds and nanoseconds, folds near seconds into the
nanoseconds by adding one of a few constant multiples of 10^9, and
subtracts the corrections in 32-bit halves over two stages. The last sync sample is read and written at the end of
the pipeline, and a clear travels down it with the pairs, so each pair sees
the last sync sample that the pairs before it left. A clear also cancels
the pairs already in the pipeline, so no sample of the old parent reaches
the servo after it. Stale messages are judged in the input stage, and a
stale Sync and a stale Delay_Req of one cycle leave it as one count of two,
so no count is deferred to a later cycle.

The servo takes at most one sample per 64 cycles and processes it in 11
cycles on a fixed schedule. The offset and its negation are formed in
32-bit halves, the four thresholds are compared in two stages, and the
decision of the state machine falls in the fourth cycle, so a step leaves in
the fifth. Each PI product of a 16-bit gain and the 64-bit offset is formed
from four 16 × 16 partial products, one per cycle, and the shifted terms are
clamped to 27 bits before the subtraction, which keeps the saturation exact.
The take latches the servo's configuration, so a register write never
acts on part of a sample. Clears, enables and disables wait until the servo
is idle, so no sample is processed with a state changed under it, and a
sample whose processing saw ENABLE clear sends no result. The holdover test compares the
system time of three cycles before with the time of the last sync sample,
split in two 32-bit halves. Each result carries the epoch of its sample, and
the clock compares it with the epoch that counts every SET and STEP already
accepted, so a step or write in between drops it. In HOLDOVER the servo
sends the integral term again after each epoch change, because such a drop
would otherwise leave the last PI word in the clock.

7 Registers
===========

The registers sit behind the AXI4-Lite slave wrapper, which handles one
write and one read at a time and holds a read back when a write is
performed in the same cycle. A write acts in the cycle in which its
response is raised, and a clock command or periodic output command is
passed to the clock as a one-cycle pulse in that cycle. The values that
would break an invariant of the clock or the matcher are refused with
SLVERR in the registers, so the units need no range checks. Counter and
interrupt events are registered once before they are applied, which keeps
the wide OR of the event sources out of the counter adders. A core counter
adds up to two events per cycle, as STALE_EPOCH needs, and saturates on the
carry of its adder.

8 Memories
==========

The memories are listed below. Arrays above 4,096 bits map to SRAM macros.

=========================================== ================================= ==============
Memory                                      Size                              Ports
=========================================== ================================= ==============
Record queue                                256 × 207 bits                    1R1W
Source queues                               (2P + 2) × 4 × 207 bits           flops
Record latch                                207 bits                          flops
Counters                                    (13P + 20) × 32 bits              flops
=========================================== ================================= ==============

9 Clock, reset and timing
=========================

The core has one clock, ``clk_i``, at 480 MHz, and one reset released
through a three-stage synchronizer. Control state is reset, so the core
leaves reset with the ToD, the system time and the servo at zero and needs
no initialization of its memories before use. A 32-bit add takes about
1.1 ns at the slow corner, so the 64-bit servo arithmetic, the 48-bit
seconds differences and the IPv4 header checksum take several stages. The
time paths that must close in one cycle are the ToD and system time adds,
which is why the ToD sums are formed in parallel and the latency corrections
are added to the registered time of the next cycle.
