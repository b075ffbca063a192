===========================
Basilicata-SPS architecture
===========================

1 Structure
===========

``sps_top`` is built from the units below, which pass packets and events in
one direction and return slots and credits in the other. Each packet is
parsed on its leg, looked up, decided by the merge, written to its slot in
DRAM, held by the playout until its deadline, paced and ordered by the shaper,
and read back, rewritten and launched by the egress. The behavior at the ports
and registers is specified in the interface specification, and this document
describes how the units produce it.

The block diagram below shows the units and the events between them. Double
lines are AXI4 channels.

::

                 +------------- leg buffer reads and space returns --------------+
                 v                                                               |
             +-------------+   desc        event                 decision        |
     rx0 --> | rx_parser 0 |-----+--> flow_lookup ---> merge and ---------> buffer_writer <==AW W B==> DRAM
     rx1 --> | rx_parser 1 |-----+         ^           slot manager                 |
             +-------------+               | cmd        ^   ^   ^                   | WRITTEN
                                           |            |   |   |                   v
                                           |            |   |   +------ FREE ---- playout
                                           |            |   |                     |     ^
                                           |            |   |             RELEASE v     | CREDIT
                                           |            |   +---------- FREE ---- shaper
                                           |            |                         |
                                           |            |                  depart v
     tx <----------------------------------|------------|----------------------- egress <==AR R==> DRAM
                                           |            +------------ FREE ------/
                                           |
     AXI4-Lite <==> regs ------------------+  configuration, parameters, commands, lookup stage
                     |   ^
               irq_o v   +--- stats <--- counter events from all units

The units are modules with the prefix ``sps_``. No unit writes the state of
another. A unit that needs a change elsewhere sends an event, and the owner
of the state applies it. The units and the state that each owns are listed
below.

============= ================================================= ================================
Unit          Function                                          Owns
============= ================================================= ================================
rx_parser     Parses and checks one leg's frames, stores the    Leg buffer, write pointer,
              datagrams, emits one descriptor per good frame    descriptor queue
flow_lookup   Joins both legs, matches the key in four ways,    Lookup table, stage
              applies staged commits, inserts flow commands
merge         Extends sequence numbers, decides each packet,    Per-flow merge state, claimed
              resyncs, counts per-leg loss, includes the slot   plane, claimed counts
              manager
buffer_writer Writes accepted packets to DRAM in decision       Decision queue, write tracking
              order and reports completions
playout       Maps RTP time, keeps slot metadata, releases      Anchors, play state, present
              packets at their deadlines                        plane, slot metadata, timer
shaper        GCRA regulator, EDD scheduler, port pacer         GCRA state, regulator buffers,
                                                                timer queue, EDD queue
pqueue        Pipelined priority queue with one leaf per flow   Its levels
egress        Reads departures, rewrites headers, launches      Read tracking, data FIFO,
              frames                                            egress flow parameters
regs          AXI4-Lite slave, configuration, commands, busy    Global registers, parameter
              tracking, interrupt                               shadow, flow enable and busy
stats         Counters with read-modify-write pipelines         Counter memories
time_base     64-bit internal time from the system time         Wrap count
============= ================================================= ================================

2 Time and formats
==================

The internal time ``now`` is a 64-bit count of nanoseconds. ``sps_time_base``
registers the integer part of ``sys_time_i`` and counts its wraps above it,
so stored times never wrap and can be compared plainly. Only keys held in the
priority queues are narrower than 64 bits. A queued key lies within a few
seconds of ``now``, so those keys are compared serially.

Extended sequence numbers are 32 bits wide and compared serially. RTP time
runs through a per-flow tick of 16.40 fixed point, and per-flow rates are
nanoseconds per byte in 14.32 fixed point. The shared structs and sizes are
defined once in ``sps_pkg``, which also declares the structs that cross unit
boundaries.

3 Events
========

The events between units are listed below with their flow control. A
feedback event is either always accepted or drains in bounded time (Section
8).

================= ============== ============================ ====================================
Event             Type           From, to                     Flow control
================= ============== ============================ ====================================
Descriptor        rx_desc_t      rx_parser to flow_lookup     Valid and ready, 128-entry queue
                                                              in each parser
Flow command      flow_cmd_t     regs to flow_lookup          Valid and ready
Lookup event      lk_event_t     flow_lookup to merge         Valid and ready, ready only with a
                                                              decision credit
Decision          decision_t     merge to buffer_writer       32 credits, one returned per
                                                              decision popped
Leg buffer read   beat address   buffer_writer to rx_parser   Data one cycle after the address
Space return      beat count     buffer_writer to rx_parser   Valid, in order per leg
WRITTEN           written_t      buffer_writer to playout     Valid and ready
RELEASE           release_t      playout to shaper            Valid, carries the flow's credit
CREDIT            flow number    shaper to playout            Valid, always accepted
Departure         depart_t       shaper to egress             Valid and ready
FREE              free_t         egress, playout and shaper   Valid and ready on each source
                                 to merge
Parameters        flow_params_t  regs to merge, playout,      Valid, each unit keeps its copy
                                 shaper and egress
Stage, commit     lk_stage_t     regs to flow_lookup          Valid, count and busy returned
Claimed, holding  bit per flow   merge and shaper to regs     Levels
Disable done      flow number    shaper to regs               Valid
Counter event     per source     all units to stats           Valid, always accepted
Counter request   cnt_request_t  regs to stats                Valid and ready, then a response
================= ============== ============================ ====================================

4 Receive path
==============

4.1 Parser
----------

Each parser examines the first beat of a frame, which holds the L2 header and
the IPv4, UDP and RTP headers of any frame it can accept. The header
checksum and the field checks are spread over a few pipeline stages. The
parser writes the datagram into its leg buffer from its write pointer while
the frame arrives, each datagram from the start of a beat, and checks at the
first beat that the whole datagram fits. A frame that is dropped rewinds the
write pointer, so nothing is freed later for it. The descriptor is pushed
into the leg's descriptor queue at the last beat, once the MAC error flag is
known. The leg buffer holds 512 beats and the descriptor queue 256 entries,
one leg buffer of 128-byte frames. They cover a DRAM write stall of about
2.2 µs at line rate for frames of 128 bytes and up (2.9 µs at 128 bytes,
and least at 147 bytes, whose datagrams take three beats).

4.2 Lookup
----------

The join takes one descriptor per cycle, alternating between the legs when
both wait. Each way computes its index from the key with a constant H3 matrix
(an XOR tree). The four ways are single-port RAMs of 1,024 entries, read in
parallel, and the lowest matching way wins. Flow commands from the registers
enter the output stream ahead of waiting descriptors. A commit stops the join
for up to 8 cycles, long enough to write eight staged entries into one way,
so each lookup sees the table wholly before or wholly after the batch.
Software reads of an entry use the ways between lookups.

4.3 Merge and slot manager
--------------------------

The merge takes one event per cycle. Packets and commands have priority, and
a FREE takes every cycle that carries neither. A packet event is admitted only
with a decision credit, so the merge pipeline itself never stalls and needs
no backpressure. The per-flow state is a 1R1W RAM read a cycle after its
address, and events of one flow in consecutive cycles see each other through
forwarding from the stages that follow the read.

The part of the update that one event passes to the next of the same flow
must settle in one cycle, so it is kept in window-relative 16-bit form. The
window test is ((seq + O − B) mod 2^16) < N, H is held as an offset from B,
and the 32-bit extended sequence number is formed outside the loop. The
resync runs, the stale tests and the loss counts depend only on the event
itself and on the state read, so they are computed beside the loop.

The slot manager follows in the same pipeline. It reads and writes the
claimed plane as 64-slot words of claimed and lap bits, with forwarding
between consecutive events on one word, and keeps the claimed count of each
flow. Each event leaves as one decision (accept, drop or command) in order.

4.4 Buffer writer
-----------------

The buffer writer handles decisions strictly in order from a 32-entry queue.
A drop returns the leg buffer space at once. An accepted packet becomes one
write burst whose beats are read from the leg buffer, and its space is
returned once the beats have been read. A command joins the write tracking
behind the outstanding writes. Because all writes use one ID, the responses
return in order, and each produces a WRITTEN event in decision order. The
tracking holds 128 writes, enough for both legs carrying new packets at
128-byte line rate against 500 ns write responses (85 outstanding). When the
playout does not take a WRITTEN, the writer holds ``bready`` low.

5 Transmit path
===============

5.1 Playout
-----------

WRITTEN events, credit returns and timer expiries share one in-order
pipeline, so an evaluation cannot miss a packet stored before it. The time
map multiplies a signed 25-bit timestamp difference by the 56-bit tick over
several stages and keeps 40 fraction bits in the anchor. Slot metadata
(deadline and length) is stored per slot, and the present plane marks the
stored packets. A 256-bit summary in flops marks the 64-slot words that hold a
present bit, so the first present slot at or after the play pointer within a
ring is found in a fixed number of cycles. Each flow has one leaf in the
playout timer queue, and re-arming overwrites it. The playout holds one
credit per free place of the shaper's regulator buffer, two after ENABLE, and
releases at most one packet per credit.

5.2 Shaper
----------

A RELEASE fills one of the two places of the flow's regulator buffer. While
the packet waits, the shaper computes its products L × RATE_T and
⌈L × RATE_X⌉, which take several pipeline stages. The older waiting packet
enters the EDD queue when it is eligible, and otherwise waits in the
regulator timer queue. Entry returns a credit to the playout. The second
place exists because the credit round trip through the playout takes about
24 cycles: with one place, a flow's next packet arrived only after its
scheduled packet had left, and 128-byte line rate over eight flows of
unequal shares reached 77.0 Mpps of the 82.2 Mpps offered. The EDD queue is keyed by {class, due date, entry
stamp}, and an extraction starts at most once every four cycles, when the
port pacer's next start has been reached and the egress is ready.

A departure feeds back into the flow's GCRA state. The regulator computes the
next TDT and G from the stored products and, if the regulator buffer holds a
packet, enters the older one or arms its timer. This loop from a departure
to the flow's next entry takes 4 cycles, because the next packet is already
in the shaper with its products and needs no round trip to the playout.

An entry takes one of two bypass registers beside the EDD queue when one is
free, and enters the queue otherwise. The queue needs 11 cycles from entry
to the earliest extraction, more than the 5.7 cycles of a port slot at
128-byte frames, so a flow whose next packet went through the queue could
take at most one slot in three. When that flow held the only waiting
packets, the port lost slots that a port loaded to line rate never makes
up. A packet in a bypass register can leave two cycles after its entry,
and the extraction compares it with the queue's root by the same key, so a
flow's two buffered packets leave in successive slots. The order between
the registers and the root is registered one cycle ahead, and an extraction
waits a cycle when the root has just changed. G subtracts λ, the shortest
entry to departure time through the queue, in place of the one slot of "An
ATM Traffic Shaper for Delay-Sensitive and Delay-Insensitive VBR Services",
Section 3.2, so the pipeline's own delay does not slow a flow below its
rate. A packet in a bypass register waits instead until G + λ, the earliest
time GCRA allows. The single-flow limit of 32 Mpps is now set by the credit
round trip through the playout.

5.3 Priority queue
------------------

``sps_pqueue`` serves as the EDD queue and both timer queues. It is a
pipelined heap with one leaf per flow (512) and one 1R1W RAM per level. An
update writes one leaf, set or empty, so a queue cannot overflow and
holds no stale entries. Each level spreads its comparisons over four cycles,
so one update and one pop can start in every four-cycle window. The minimum
reflects the updates accepted a fixed number of cycles earlier, and a popped
leaf is not shown again. Equal keys resolve to the lower leaf.

5.4 Egress
----------

For each departure the egress reserves room for the packet in its 512-beat
data FIFO and issues one read burst, keeping up to 64 reads outstanding. Data
returns in order. When the last beat of a packet arrives, a FREE goes to the
merge through a small queue, and ``rready`` is held low only while that queue
is full. The editor reads the flow's egress parameters, builds the L2 header,
rewrites the IPv4 and UDP fields and the SSRC, recomputes the IPv4 checksum,
updates the UDP checksum incrementally and shifts the datagram behind the 14
or 18 header bytes. The launch gate holds the first beat until its launch
time and flags late launches. The egress raises its ready to the shaper only
with room for one more packet of 33 beats and a free read slot, and keeps it
raised until it has taken a departure.

6 Slot lifecycle
================

A slot passes through the states below, and each transition has one owner.
A slot is written only while claimed and not yet read, and read only after its
write has completed.

============ ============ ================================================ =====================
From         To           Event                                            Owner
============ ============ ================================================ =====================
free         writing      Packet accepted, slot claimed                    merge
writing      present      Write completed, WRITTEN stored                  playout
writing      free         WRITTEN discarded (below P, errored, disabled    playout, merge
                          flow), FREE
present      released     RELEASE into the regulator buffer                playout
present      free         Flush on disable, FREE by word                   playout, merge
released     free         Disable while in the regulator buffer, FREE      shaper, merge
released     reading      Extraction, read issued                          shaper, egress
reading      free         Last read beat, FREE                             egress, merge
============ ============ ================================================ =====================

Because the FREE of a slot follows the last DRAM access to it, a new write
to the slot is issued only after the previous read has returned, and no
address hazard check is needed. The window [B, B + N) of the merge is exact
for the same reason. B advances only on the egress FREEs of packets that were
read, so it does not pass a packet that is still due or still waits in the
shaper. The playout passes a sequence number only by releasing it or by
skipping it for a later present packet, and the egress FREE of that packet
moves B past the skipped number.

The one exception is the restart of a flow that holds no slot. When a
resync maps its packet beyond the window of such a flow, the merge moves B
to the packet and writes it flagged START, and the playout moves P to it
when the write completes. Nothing of the flow is on its way, so nothing
below the new B is lost. The merge tells a held flow by the slot manager's
claimed flag, registered a cycle ahead, together with a compare against
the claims and FREEs of the flow still in the stages between the rules and
the slot manager.

7 Memories
==========

The memories sit behind the RAM wrappers in ``rtl/common``, and arrays above
4,096 bits map to SRAM macros. The sizes are listed below.

=========================================== ================================= ==============
Memory                                      Size                              Ports
=========================================== ================================= ==============
Leg buffers                                 2 × 512 × 512 bits                1R1W
Descriptor queues                           2 × 256 × 214 bits                1R1W
Lookup ways                                 4 × 1,024 × 59 bits               1RW
Decision queue                              32 × decision_t                   1R1W
Merge flow state                            512 × about 560 bits              1R1W
Claimed plane                               256 words × 128 bits              1R1W
Claimed counts                              512 × 15 bits                     1R1W
Write tracking                              128 × written_t                   1R1W
Present plane                               256 words × 64 bits, summary in   1R1W
                                            flops
Slot metadata                               16,384 × about 44 bits            1R1W
Playout flow state and anchors              512 × about 280 bits              1R1W
Playout timer queue                         512 leaves                        1R1W per level
GCRA state, regulator buffers, records      512 × about 350 bits              1R1W
Regulator timer queue                       512 leaves                        1R1W per level
EDD queue                                   512 leaves of up to 80 bits       1R1W per level
Egress data FIFO                            512 × 512 bits                    1R1W
Egress flow parameters                      512 × about 260 bits              1R1W
Parameter shadow in regs                    512 × 487 bits                    1RW
Per-flow-and-leg counters                   512 × 2 × 9 × 48 bits             1R1W
Per-flow counters                           512 × 9 × 48 bits                 1R1W
Per-leg and global counters                 30 × 48 bits                      flops
=========================================== ================================= ==============

The merge state includes the resync time and the time of each leg's last
in-window packet, which the stale window and the leg holdoff need. Each of
the three queues has one leaf per flow, so the playout timer queue needs no
spare entries for stale timers.

8 Clock, reset and flow control
===============================

8.1 Clock and reset
-------------------

The block has one clock, ``clk_i``, at 480 MHz. ``rst_ni`` resets the
control registers asynchronously and is released through a three-stage
synchronizer. While the block is in reset no port accepts a transfer and
every valid output is low. After reset, the units whose memories are read
before being written clear them and then raise their ``init_done``. The
receive parsers drop frames until all have finished and software has set
RX_ENABLE. Arithmetic is pipelined for the clock. A 32-bit add takes 1.1 ns
and a 16 × 16 multiply 1.5 ns at the slow corner, so the 64-bit comparisons,
the 12 × 46-bit GCRA products and the 25 × 56-bit time map product take
several stages.

8.2 Flow control
----------------

The receive legs have no backpressure, so a loss is always a counted drop at the
parser, for leg buffer space or a full descriptor queue. Inside the block the
forward paths use valid and ready or credits. The feedback paths follow two
rules, which break all cycles of waits between units.

1. FREE and CREDIT are always consumed. The merge admits a packet only with a
   decision credit, so its pipeline never stalls, and it takes a FREE in every
   cycle without a packet or command. Descriptors arrive at most once per
   cycle from both legs together, which leaves at least 38 % of the cycles
   free at minimum frames. The shaper always takes a RELEASE, because it
   arrives with the credit, and CREDIT is always taken by the playout.
2. The AXI4 master waits only on ``awready``, ``wready`` and ``arready``, or
   on ``bready`` and ``rready``, which the block holds low only while a
   WRITTEN or FREE cannot be passed on. Each of these waits ends when the
   DRAM responds or when the merge takes a FREE.

8.3 Deadlock
------------

The loops between units are broken as follows. The buffer writer can wait on
the playout to take a WRITTEN, and the playout can wait on the merge to take
a FREE. The merge takes a FREE in each cycle without a packet, and a packet
needs a decision credit that only the stalled writer could return, so the
merge soon takes the FREE and the playout moves on. The same holds for the
FREEs of the egress and of the shaper. The shaper waits only on the egress,
the egress only on ``tready`` and the DRAM, and the queues of the shaper and
the playout hold one entry per flow, so no insertion waits for an extraction.
If the port stalls, packets collect in the rings, and the merge drops the
excess as too far or overrun, which is counted. A flow command travels the
same paths with a decision credit and waits behind nothing but earlier
events.
