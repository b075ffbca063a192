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
Counter events    pulse structs        every unit to regs         Every cycle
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
per cycle from the source queues into the record queue, a 1R1W RAM of 256
records behind the RAM wrapper. The registers hold the head record in a
latch, so the eight words of one record are read without a lock.

6 Matcher and servo
===================

The matcher sees at most one receive message and one Delay_Req per cycle. It
forms each difference of PTP times as signed seconds and nanoseconds, and
converts only near differences to 48.16 by adding one of a few constant
multiples of 10^9, so no multiply is needed. Its differences are pipelined
over a few cycles, which is harmless because slave port messages arrive far
apart.

The servo takes at most one sample per 64 cycles and processes it as a
fixed sequence of steps within that budget. The 16 × 64-bit products of the
PI update are formed from partial products over several cycles, and every
division is a shift. Each result carries the epoch of its sample, and the
clock compares it with the current epoch in the cycle in which it applies
the result, so a step or write in between drops it.

7 Memories
==========

The memories are listed below. Arrays above 4,096 bits map to SRAM macros.

=========================================== ================================= ==============
Memory                                      Size                              Ports
=========================================== ================================= ==============
Record queue                                256 × 207 bits                    1R1W
Source queues                               (2P + 2) × 4 × 207 bits           flops
Record latch                                207 bits                          flops
Counters                                    (13P + 19) × 32 bits              flops
=========================================== ================================= ==============

8 Clock, reset and timing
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
