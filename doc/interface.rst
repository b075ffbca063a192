======================================
Basilicata-SPS interface specification
======================================

1 Design
========

``sps_top`` is a seamless protection switching engine for up to 512 RTP
flows. Each flow arrives twice, as RTP over UDP over IPv4, on two receive legs
that belong to independent networks. The block keeps the first copy of each
RTP sequence number, writes it into the flow's ring of 2,048-byte slots in
external DRAM, releases it at its playout deadline and transmits it on one
port. Before transmission each flow is paced by a GCRA regulator and ordered
by an earliest-due-date scheduler with two classes, and its headers are
rewritten. Software configures the block, the flows and the flow lookup
through an AXI4-Lite port and reads statistics counters there.

A packet passes the receive parser of its leg, the flow lookup, the merge and
slot manager, the buffer writer, the playout, the shaper and the egress, in
that order. Their behavior is specified here as it is seen at the ports and
registers of ``sps_top``.

2 Clock, reset and time
=======================

2.1 Clock
---------

All ports are synchronous to the rising edge of ``clk_i``. The block is
designed for 480 MHz, a period of 2.083 ns.

2.2 Reset
---------

``rst_ni`` is active low. Its assertion resets the block at once, and its
release takes effect through a synchronizer at the third rising edge of
``clk_i`` at which ``rst_ni`` is high. The block is in reset from the
assertion up to and including that edge. The first cycle after reset is the
cycle that follows it.

In reset no port accepts a transfer and every valid output is low. The
ready outputs (``s_axil_awready_o``, ``s_axil_wready_o``,
``s_axil_arready_o``, ``m_axi_bready_o`` and ``m_axi_rready_o``), the valid
outputs (``tx_axis_tvalid_o``, ``m_axi_awvalid_o``, ``m_axi_wvalid_o``,
``m_axi_arvalid_o``, ``s_axil_bvalid_o`` and ``s_axil_rvalid_o``) and
``irq_o`` are held low. Beats on the receive legs are ignored.
Initialization after reset is specified in Section 15.

2.3 Time
--------

``sys_time_i`` is the system time of the chip's PTP clock in nanoseconds, with
48 integer and 16 fraction bits. It is synchronous to ``clk_i`` and must not
decrease. The block works with ``now``, a 64-bit count of whole nanoseconds.
The low 48 bits of ``now`` are ``sys_time_i[63:16]`` registered once, so
``now`` lags ``sys_time_i`` by one cycle and drops the fraction. The high 16
bits count the wraps of the 48-bit integer part since reset, so ``now`` keeps
increasing and stored times never wrap. ``now`` is zero in reset and in the
first cycle after it. At 480 MHz it advances by 2 or 3 in each cycle.

When ``sys_time_i`` comes from the PTP core (``sps_ptp_top``), the engine
must be reset whenever the core is, because the core's reset sets its system
time to zero.

Times in this specification are values of ``now`` in nanoseconds. The
arrival time of a frame is ``now`` in the cycle of its first beat.

3 Ports
=======

3.1 Port list
-------------

The ports of ``sps_top`` are listed below. Widths are in bits.

================== === ===== =====================================================
Port               Dir Width Description
================== === ===== =====================================================
clk_i              in  1     Clock
rst_ni             in  1     Reset, active low, asserted asynchronously
sys_time_i         in  64    System time, ns in 48.16 fixed point
rx0_axis_tdata_i   in  512   Receive leg 0 data, frame byte 0 of a beat in bits 7:0
rx0_axis_tkeep_i   in  64    Receive leg 0 byte enables, contiguous from bit 0
rx0_axis_tlast_i   in  1     Receive leg 0 last beat of a frame
rx0_axis_tuser_i   in  1     Receive leg 0 MAC error flag, sampled with tlast
rx0_axis_tvalid_i  in  1     Receive leg 0 beat valid
rx1_axis_tdata_i   in  512   Receive leg 1 data
rx1_axis_tkeep_i   in  64    Receive leg 1 byte enables
rx1_axis_tlast_i   in  1     Receive leg 1 last beat of a frame
rx1_axis_tuser_i   in  1     Receive leg 1 MAC error flag, sampled with tlast
rx1_axis_tvalid_i  in  1     Receive leg 1 beat valid
tx_axis_tdata_o    out 512   Transmit data, frame byte 0 of a beat in bits 7:0
tx_axis_tkeep_o    out 64    Transmit byte enables, contiguous from bit 0
tx_axis_tlast_o    out 1     Transmit last beat of a frame
tx_axis_tvalid_o   out 1     Transmit beat valid
tx_axis_tready_i   in  1     Transmit ready
m_axi_awid_o       out 4     Write address ID, always 0
m_axi_awaddr_o     out 48    Write address, the first byte of a slot
m_axi_awlen_o      out 8     Write burst length, beats minus 1 (0 to 31)
m_axi_awsize_o     out 3     Always 6 (64-byte beats)
m_axi_awburst_o    out 2     Always 1 (INCR)
m_axi_awlock_o     out 1     Always 0
m_axi_awcache_o    out 4     Always 4'b0011
m_axi_awprot_o     out 3     Always 0
m_axi_awvalid_o    out 1     Write address valid
m_axi_awready_i    in  1     Write address ready
m_axi_wdata_o      out 512   Write data
m_axi_wstrb_o      out 64    Write strobes, all ones but on the last beat of a burst
m_axi_wlast_o      out 1     Last write beat of a burst
m_axi_wvalid_o     out 1     Write data valid
m_axi_wready_i     in  1     Write data ready
m_axi_bid_i        in  4     Write response ID, ignored
m_axi_bresp_i      in  2     Write response, SLVERR or DECERR is a write error
m_axi_bvalid_i     in  1     Write response valid
m_axi_bready_o     out 1     Write response ready
m_axi_arid_o       out 4     Read address ID, always 0
m_axi_araddr_o     out 48    Read address, the first byte of a slot
m_axi_arlen_o      out 8     Read burst length, beats minus 1 (0 to 31)
m_axi_arsize_o     out 3     Always 6 (64-byte beats)
m_axi_arburst_o    out 2     Always 1 (INCR)
m_axi_arlock_o     out 1     Always 0
m_axi_arcache_o    out 4     Always 4'b0011
m_axi_arprot_o     out 3     Always 0
m_axi_arvalid_o    out 1     Read address valid
m_axi_arready_i    in  1     Read address ready
m_axi_rid_i        in  4     Read data ID, ignored
m_axi_rdata_i      in  512   Read data
m_axi_rresp_i      in  2     Read response, SLVERR or DECERR is a read error
m_axi_rlast_i      in  1     Last read beat of a burst
m_axi_rvalid_i     in  1     Read data valid
m_axi_rready_o     out 1     Read data ready
s_axil_awaddr_i    in  16    Register write address, in bytes
s_axil_awprot_i    in  3     Ignored
s_axil_awvalid_i   in  1     Register write address valid
s_axil_awready_o   out 1     Register write address ready
s_axil_wdata_i     in  32    Register write data
s_axil_wstrb_i     in  4     Write strobes (Section 4.2)
s_axil_wvalid_i    in  1     Register write data valid
s_axil_wready_o    out 1     Register write data ready
s_axil_bresp_o     out 2     Register write response, OKAY or SLVERR
s_axil_bvalid_o    out 1     Register write response valid
s_axil_bready_i    in  1     Register write response ready
s_axil_araddr_i    in  16    Register read address, in bytes
s_axil_arprot_i    in  3     Ignored
s_axil_arvalid_i   in  1     Register read address valid
s_axil_arready_o   out 1     Register read address ready
s_axil_rdata_o     out 32    Register read data
s_axil_rresp_o     out 2     Register read response, OKAY or SLVERR
s_axil_rvalid_o    out 1     Register read data valid
s_axil_rready_i    in  1     Register read data ready
irq_o              out 1     Interrupt, active high level
================== === ===== =====================================================

3.2 Receive legs
----------------

Each receive leg is an AXI4-Stream without ``tready``, so the block must take
a beat in each cycle in which ``tvalid`` is high. A frame is the sequence of
valid beats up to and including the beat with ``tlast`` high. Byte *i* of a
beat is ``tdata[8i+7:8i]``, and byte 0 of a frame is byte 0 of its first
beat. ``tkeep`` is contiguous from bit 0, and all ones on all beats but the
last. The frame carries no FCS. ``tuser`` is sampled only on the last beat,
where it flags a MAC error. Beats of one frame may be separated by cycles in
which ``tvalid`` is low.

3.3 Transmit port
-----------------

The transmit port uses the byte order of the receive legs, with ``tkeep``
contiguous from bit 0 and all ones on all beats but the last, and carries no
FCS. Once the first beat of a frame is valid, ``tvalid`` stays high until the
last beat has been transferred. The MAC appends the FCS and pads frames
shorter than 60 bytes.

3.4 Packet memory
-----------------

The AXI4 master writes and reads whole slots of the packet memory. The slot
with index *s* begins at byte address BUF_BASE + 2048 × *s*. BUF_BASE is 2 KiB
aligned, so no burst crosses a 4 KiB boundary. A packet of datagram length
*TL* is one INCR burst of ⌈TL/64⌉ beats that starts at the first byte of its
slot. On a write, all beats but the last have all strobes set, and the last
beat's strobes cover only the remaining datagram bytes.

Both directions use ID 0, so responses return in order. Up to 128 writes and
64 reads are outstanding. ``m_axi_bready_o`` is low only while the playout
cannot take the completion of a write, and ``m_axi_rready_o`` is low only
while the egress cannot hand a freed slot back to the merge. A response of
OKAY or EXOKAY is a success, and SLVERR or DECERR is an error (Sections 10.3
and 13.4).

3.5 Control port and interrupt
------------------------------

The control port is an AXI4-Lite slave with 16-bit byte addresses and 32-bit
data. Its registers are specified in Section 4. ``irq_o`` is high while any
bit of IRQ_STATUS is set together with the same bit of IRQ_MASK.

4 Registers
===========

4.1 Register map
----------------

The registers are 32 bits wide and are listed below with their byte offsets.
Field bits not listed read 0.

========== ============== ====== ============ ===================================================
Offset     Name           Access Reset        Fields
========== ============== ====== ============ ===================================================
0x000      ID             RO     0x53505331   [31:0] identification, "SPS1"
0x004      VERSION        RO     0x00010000   [31:0] version 1.0
0x008      CTRL           RW     0            [0] RX_ENABLE, receive legs enabled
0x00C      STATUS         RO     0            [0] INIT_DONE, initialization finished
0x010      BUF_BASE_LO    RW     0            [31:11] packet memory base bits 31:11,
                                              [10:0] read 0
0x014      BUF_BASE_HI    RW     0            [15:0] packet memory base bits 47:32
0x018      PORT_RATE_LO   RW     0x147AE148   [31:0] port rate bits 31:0
0x01C      PORT_RATE_HI   RW     0            [13:0] port rate bits 45:32
0x020      PORT_OVERHEAD  RW     24           [7:0] bytes added to each frame on the line
0x024      EGRESS_LATENCY RW     0            [15:0] launch hold in ns, 0 disables the hold
0x028      RESYNC_K       RW     2            [3:0] resync run length (Section 9.1)
0x02C      STALE_WINDOW   RW     10,000,000   [31:0] life of the stale-source tests in ns
0x030      LEG_HOLDOFF    RW     1,000,000    [31:0] leg silence before a late resync in ns
0x034      MAP_LIMIT      RW     100,000,000  [31:0] largest mapped-to-arrival distance in ns
0x040      IRQ_STATUS     W1C    0            [7:0] interrupt status (Section 6)
0x044      IRQ_MASK       RW     0            [7:0] interrupt enable per status bit
0x100      FLOW_SEL       RW     0            [8:0] FLOW, the flow of FLOW_CMD and FLOW_STATUS
0x104      FLOW_CMD       WO     0            [2:0] 1 WRITE, 2 READ, 3 ENABLE, 4 DISABLE
0x108      FLOW_STATUS    RO     0            [0] ENABLED, [1] BUSY, [2] PENDING,
                                              [3] REFUSED
0x140+4i   FLOW_PARAMi    RW     0            parameter staging, i = 0 to 17 (Section 4.3)
0x200      LK_KEY_IP      RW     0            [31:0] destination IPv4 address of the key
0x204      LK_KEY_PORT    RW     0            [15:0] destination UDP port, [16] LEG
0x208      LK_ENTRY       RW     0            [9:0] INDEX, [13:12] WAY, [16] VALID,
                                              [28:20] FLOW
0x20C      LK_CMD         WO     0            [2:0] 1 STAGE, 2 COMMIT, 3 READ, 4 CLEAR
0x210      LK_STATUS      RO     0            [3:0] COUNT of staged entries, [8] BUSY,
                                              [9] FULL
0x214      LK_RD_KEY_IP   RO     0            [31:0] destination IPv4 address of the entry read
0x218      LK_RD_KEY_PORT RO     0            [15:0] destination UDP port, [16] LEG
0x21C      LK_RD_ENTRY    RO     0            [16] VALID, [28:20] FLOW
0x220      LK_HASH01      RO     0            [9:0] way 0 index, [25:16] way 1 index
0x224      LK_HASH23      RO     0            [9:0] way 2 index, [25:16] way 3 index
0x300      CNT_SEL        RW     0            [3:0] INDEX, [8] LEG, [24:16] FLOW,
                                              [29:28] GROUP
0x304      CNT_CMD        WO     0            [1:0] 1 READ, 2 READ_CLEAR
0x308      CNT_STATUS     RO     0            [0] BUSY
0x30C      CNT_DATA_LO    RO     0            [31:0] count bits 31:0
0x310      CNT_DATA_HI    RO     0            [15:0] count bits 47:32
========== ============== ====== ============ ===================================================

4.2 Access rules
----------------

Bits 1:0 of the address and ``s_axil_awprot_i`` and ``s_axil_arprot_i``
are ignored. The write strobes select the bytes of a read-write register
that a write replaces, and the bits of IRQ_STATUS that it may clear. A write
to FLOW_CMD, LK_CMD or CNT_CMD acts only when strobe 0 is set. A write to a
read-only register or bit is ignored and answered with OKAY, and a read of a
write-only register returns 0 with OKAY. An offset that holds no register is
answered with SLVERR, and a read of it returns 0. Writing a 1 to a bit of
IRQ_STATUS clears it.

A register access is answered only after its effect is visible to the units.
A change of a global register applies to the events that a unit starts to
process after the write response, while an event already inside a unit may
still use the previous value. BUF_BASE may be changed only while no flow is
enabled or busy.

PORT_RATE is a rate in nanoseconds per byte in 14.32 fixed point. Its reset
value is 0.08 ns per byte, 100 Gb/s. PORT_OVERHEAD is 24 at reset, which
covers preamble, FCS and inter-frame gap.

4.3 Flow parameters
-------------------

FLOW_PARAM0 to FLOW_PARAM17 stage the parameters of one flow for FLOW_CMD
WRITE and receive them on FLOW_CMD READ. Their layout is given below.

============ ====== ==========================================================
Register     Offset Fields
============ ====== ==========================================================
FLOW_PARAM0  0x140  [13:0] RING_BASE, [19:16] RING_LOG2, [24] CLASS_TWO,
                    [25] VLAN_EN
FLOW_PARAM1  0x144  [31:0] TICK bits 31:0
FLOW_PARAM2  0x148  [23:0] TICK bits 55:32
FLOW_PARAM3  0x14C  [29:0] DELAY
FLOW_PARAM4  0x150  [31:0] RATE_X bits 31:0
FLOW_PARAM5  0x154  [13:0] RATE_X bits 45:32
FLOW_PARAM6  0x158  [31:0] RATE_T bits 31:0
FLOW_PARAM7  0x15C  [13:0] RATE_T bits 45:32
FLOW_PARAM8  0x160  [31:0] TAU
FLOW_PARAM9  0x164  [11:0] NOMINAL_LEN, [18:16] VLAN_PCP, [31:20] VLAN_VID
FLOW_PARAM10 0x168  [31:0] DST_MAC bits 31:0
FLOW_PARAM11 0x16C  [15:0] DST_MAC bits 47:32, [31:16] SRC_MAC bits 15:0
FLOW_PARAM12 0x170  [31:0] SRC_MAC bits 47:16
FLOW_PARAM13 0x174  [31:0] SRC_IP
FLOW_PARAM14 0x178  [31:0] DST_IP
FLOW_PARAM15 0x17C  [15:0] SRC_PORT, [31:16] DST_PORT
FLOW_PARAM16 0x180  [31:0] SSRC
FLOW_PARAM17 0x184  [5:0] DSCP
============ ====== ==========================================================

The fields are defined below. MAC addresses, IPv4 addresses, ports and the
SSRC are numbers whose most significant byte is sent first on the wire.

=========== ===== ========= ===================================================
Field       Width Format    Meaning
=========== ===== ========= ===================================================
RING_BASE   14    slot      First slot of the flow's ring, a multiple of N
RING_LOG2   4     integer   log2 of the ring size N, 2 to 14 (N = 4 to 16,384)
CLASS_TWO   1     flag      0 class I (delay sensitive), 1 class II
VLAN_EN     1     flag      Transmitted frames carry an 802.1Q tag
TICK        56    16.40 ns  Duration of one RTP timestamp tick
DELAY       30    ns        Playout delay added to the mapped time
RATE_X      46    14.32 ns  Peak spacing per frame byte, X = L × RATE_X
RATE_T      46    14.32 ns  Sustained spacing per frame byte, T = L × RATE_T
TAU         32    ns        Burst tolerance τ
NOMINAL_LEN 12    bytes     Nominal frame length L_nom for δ, FCS excluded
VLAN_PCP    3     integer   Priority code point of the transmitted tag
VLAN_VID    12    integer   VLAN ID of the transmitted tag
DST_MAC     48    address   Destination MAC address of transmitted frames
SRC_MAC     48    address   Source MAC address of transmitted frames
SRC_IP      32    address   IPv4 source address of transmitted packets
DST_IP      32    address   IPv4 destination address of transmitted packets
SRC_PORT    16    integer   UDP source port of transmitted packets
DST_PORT    16    integer   UDP destination port of transmitted packets
SSRC        32    integer   RTP SSRC of transmitted packets
DSCP        6     integer   DSCP of transmitted packets
=========== ===== ========= ===================================================

The block does not check the values. Rings of different flows must not
overlap, and a ring size, base or rate outside its range gives undefined
results for the flows concerned. TICK should be the 16.40 value nearest to
10^9 divided by the RTP clock rate (11,111.111 ns at 90 kHz).

The ring must hold every packet of the flow from its arrival until the
egress has read it, because the window base B waits for each released
packet (Section 9.6). RING_LOG2 should give the smallest power of two for
which

    N ≥ r × (DELAY + skew + latency) + 2

where r is the flow's highest packet rate in packets per ns, skew is the
largest difference in delay between the two legs, and latency is the write
latency plus the read latency of the packet memory, all in ns. The 2 covers
the two packets that the regulator buffer may hold (Section 12.1). A smaller
ring drops packets as too far while a released packet waits in the shaper. A
run of K such packets with ext − H ≥ N can also resync the flow (Section
9.4), after which packets can leave out of RTP sequence order.

4.4 Flow commands
-----------------

A write to FLOW_CMD starts a command on the flow in FLOW_SEL. The commands
are listed below with the states of the flow in which they are refused.

========= ======================================================= ==================
Command   Action                                                  Refused while
========= ======================================================= ==================
1 WRITE   Copies FLOW_PARAM0 to 17 into the flow's parameters     enabled or busy
2 READ    Copies the flow's parameters into FLOW_PARAM0 to 17     never
3 ENABLE  Sets ENABLED and enables the flow (Section 14)          enabled or busy
4 DISABLE Clears ENABLED, sets BUSY, disables the flow            disabled
========= ======================================================= ==================

A command is also refused while the previous FLOW_CMD is pending and
before INIT_DONE is set, and a write of any other code is refused. PENDING is set
by an accepted command and cleared once its action is complete, which for
ENABLE and DISABLE is when the command has entered the command path of
Section 14.3. The command uses FLOW_SEL and FLOW_PARAM as they are when
FLOW_CMD is written.

FLOW_STATUS.ENABLED and BUSY show the state of the flow in FLOW_SEL at the
time of the read. A flow is busy from its DISABLE until the shaper has
completed that disable, and also while any slot of its ring is claimed or
while the shaper holds a packet of it.

A refused command has no other effect. It sets FLOW_STATUS.REFUSED and
IRQ_STATUS bit CFG_REFUSED. REFUSED shows the outcome of the most recent
FLOW_CMD or LK_CMD write, so an accepted command of either register clears it.

4.5 Lookup commands
-------------------

A write to LK_CMD starts one of the commands below.

========= ======================================================================
Command   Action
========= ======================================================================
1 STAGE   Adds {WAY, INDEX, VALID, key from LK_KEY_IP and LK_KEY_PORT, FLOW} to
          the stage. Refused when the stage holds 8 entries.
2 COMMIT  Applies the staged entries to the table at once (Section 8.3), then
          empties the stage and sets IRQ_STATUS bit COMMIT_DONE.
3 READ    Loads LK_RD_KEY_IP, LK_RD_KEY_PORT and LK_RD_ENTRY from entry INDEX
          of way WAY.
4 CLEAR   Empties the stage.
========= ======================================================================

A lookup command is refused while LK_STATUS.BUSY is set, which is during a
COMMIT or READ, and before INIT_DONE is set. A write of any other code is
refused. A COMMIT with an empty stage changes no entry and sets COMMIT_DONE.
When two staged entries name the same way and index, the one staged later is
written. LK_HASH01 and LK_HASH23 show at all times the indexes of the key in
LK_KEY_IP and LK_KEY_PORT (Section 8.1).

4.6 Counter access
------------------

Software selects a counter in CNT_SEL and writes CNT_CMD. CNT_STATUS.BUSY is
set until the count has been loaded into CNT_DATA_LO and CNT_DATA_HI, which
then hold it until the next command. READ_CLEAR also sets the counter to zero
in the same step. A CNT_CMD written while BUSY is set, or with any other code,
is ignored. Before INIT_DONE a command waits, BUSY set, until the counters
have been cleared. FLOW is ignored for groups 0 and 3, LEG for groups 2 and 3.
An INDEX above the last counter of its group reads 0, and clearing it has no
effect.

5 Counters
==========

Counters are 48 bits wide and wrap. They are selected by GROUP, INDEX, FLOW
and LEG in CNT_SEL, as listed below.

===== ========================== =========== =========================
GROUP Scope                      Selected by INDEX values
===== ========================== =========== =========================
0     per leg                    LEG         rx_counter_e, 0 to 13
1     per flow and leg           FLOW, LEG   flow_leg_counter_e, 0 to 8
2     per flow                   FLOW        flow_counter_e, 0 to 8
3     global                     none        global_counter_e, 0 to 1
===== ========================== =========== =========================

The counters of group 0 are listed below. Each frame of a leg counts once in
counters 0 to 11. Each frame counted in RXC_FRAME later counts once
more, in RXC_LOOKUP_MISS, RXC_DISABLED or FLC_RECEIVED of its flow and leg.

===== ================= ===============================================================
INDEX Name              Counts
===== ================= ===============================================================
0     RXC_FRAME         Good frames passed to the lookup
1     RXC_MAC_ERROR     Frames dropped for the MAC error flag
2     RXC_NOT_IPV4      Frames dropped as not IPv4
3     RXC_OPTIONS       Frames dropped for an IHL other than 5
4     RXC_FRAGMENT      Frames dropped as fragments
5     RXC_NOT_UDP       Frames dropped as not UDP
6     RXC_CHECKSUM      Frames dropped for the IPv4 header checksum
7     RXC_LENGTH        Frames dropped for a length error
8     RXC_NOT_RTP       Frames dropped as not RTP version 2
9     RXC_BUF_OVERFLOW  Frames dropped for lack of leg buffer space
10    RXC_DESC_OVERFLOW Frames dropped for a full descriptor queue
11    RXC_NOT_READY     Frames dropped while the block was not ready
12    RXC_LOOKUP_MISS   Good frames whose key is not in the lookup table
13    RXC_DISABLED      Good frames that hit a disabled flow
===== ================= ===============================================================

The counters of group 1 are listed below. Each packet counted in
FLC_RECEIVED also counts once in one of FLC_ACCEPTED, FLC_DUPLICATE,
FLC_LATE, FLC_TOO_FAR, FLC_OVERRUN and FLC_STALE, except a new-SSRC resync
candidate that causes no resync (Section 9.3).

===== ================= ===============================================================
INDEX Name              Counts
===== ================= ===============================================================
0     FLC_RECEIVED      Packets that hit the enabled flow on the leg
1     FLC_ACCEPTED      Packets accepted into a slot
2     FLC_DUPLICATE     Packets whose slot already holds the same sequence number
3     FLC_LATE          Packets below the window base
4     FLC_TOO_FAR       Packets beyond the window
5     FLC_OVERRUN       Packets whose slot still holds the sequence number N below
6     FLC_STALE         Packets of the previous source after a resync
7     FLC_LOST          Sequence numbers missing on the leg (Section 9.5)
8     FLC_OUT_OF_ORDER  Packets at or below the highest sequence number of the leg
===== ================= ===============================================================

The counters of group 2 are listed below.

===== ================= ===============================================================
INDEX Name              Counts
===== ================= ===============================================================
0     FC_RESYNC         Resyncs of the merge (Section 9.4)
1     FC_TS_JUMP        Re-anchors of the time map for a timestamp jump
2     FC_SKIPPED        Sequence numbers passed over by the playout
3     FC_DISCARDED      Written packets discarded below the play pointer
4     FC_FLUSHED        Packets removed from the playout by a disable
5     FC_TX_PACKETS     Frames transmitted
6     FC_TX_BYTES       Bytes of transmitted frames, FCS excluded
7     FC_OVERDUE        Departures after their due date
8     FC_LATE_LAUNCH    Frames launched late (Section 13.3)
===== ================= ===============================================================

The counters of group 3 are listed below.

===== ================= ===============================================================
INDEX Name              Counts
===== ================= ===============================================================
0     GC_WRITE_ERROR    Write bursts answered with SLVERR or DECERR
1     GC_READ_ERROR     Packets with a read beat answered with SLVERR or DECERR
===== ================= ===============================================================

Counting is exact from the time INIT_DONE is set. Events that occur before
then may be lost.

6 Interrupts
============

The bits of IRQ_STATUS (``irq_bit_e``) are listed below. A bit is set by its
event and stays set until software writes a 1 to it.

=== ================ ==========================================================
Bit Name             Set when
=== ================ ==========================================================
0   WRITE_ERROR      A write burst is answered with SLVERR or DECERR
1   READ_ERROR       A packet is dropped for a read error
2   RX_OVERFLOW      A frame is dropped for leg buffer or descriptor overflow
3   CFG_REFUSED      A FLOW_CMD or LK_CMD is refused
4   COMMIT_DONE      A lookup COMMIT has been applied
5   FLOW_DRAINED     A disabled flow stops being busy
6   LATE_LAUNCH      A frame is launched late
7   OVERDUE          A packet departs after its due date
=== ================ ==========================================================

7 Frame acceptance
==================

7.1 Fields
----------

The receive parser examines the frame's L2 header and the start of the IPv4
datagram that follows it. The L2 header is 18 bytes long (h = 18) when the
EtherType at frame bytes 12 and 13 is 0x8100, and 14 bytes long (h = 14)
otherwise. Datagram byte *d* is frame byte h + *d*. The fields used are
listed below.

============== ============== ====================================================
Field          Datagram bytes Use
============== ============== ====================================================
EtherType      before byte 0  Frame bytes h − 2 and h − 1, must be 0x0800
Version, IHL   0              Version (bits 7:4) 4, IHL (bits 3:0) 5
Total length   2 to 3         TL, the datagram length
Flags, offset  6 to 7         MF (bit 13) and the fragment offset (bits 12:0)
Protocol       9              17 (UDP)
Header         0 to 19        IPv4 header checksum
Destination    16 to 19       Destination IPv4 address, part of the lookup key
UDP dest port  22 to 23       Part of the lookup key
UDP length     24 to 25       Must be TL − 20
RTP version    28, bits 7:6   Must be 2
RTP sequence   30 to 31       seq
RTP timestamp  32 to 35       ts
RTP SSRC       36 to 39       ssrc
============== ============== ====================================================

The remaining fields are not checked, among them the MAC addresses, the VLAN
ID, DF, TTL, the UDP checksum and the RTP padding, extension, CSRC count,
marker and payload type.

7.2 Drop reasons
----------------

A frame is dropped for the first reason that applies, in the order of the
table below, and counted in that reason's counter of its leg. A frame for
which none applies is passed to the lookup and counted in RXC_FRAME. Frame
length *F* is the number of bytes in the frame. Bytes beyond the end of a
frame read as zero for the checks of rows 2 to 8. Such bytes exist only in a
frame shorter than 60 bytes, which fails row 7 at the latest.

=== ================= =========================================================
Row Counter           Condition
=== ================= =========================================================
0   RXC_NOT_READY     The block is not ready at the frame's first beat (Section
                      15)
1   RXC_MAC_ERROR     ``tuser`` is high on the last beat
2   RXC_NOT_IPV4      The EtherType after at most one 802.1Q tag is not 0x0800,
                      or the IP version is not 4
3   RXC_OPTIONS       IHL is not 5
4   RXC_FRAGMENT      MF is set or the fragment offset is not zero
5   RXC_NOT_UDP       The protocol is not 17
6   RXC_CHECKSUM      The ones' complement sum of the ten 16-bit words of the
                      IPv4 header is not 0xFFFF
7   RXC_LENGTH        TL is below 40 or above 2048, or F ≠ max(h + TL, 60), or
                      the UDP length is not TL − 20
8   RXC_NOT_RTP       The RTP version is not 2
9   RXC_BUF_OVERFLOW  At the first beat the leg buffer has fewer than ⌈TL/64⌉
                      free beats
10  RXC_DESC_OVERFLOW At the last beat the descriptor queue is full
=== ================= =========================================================

Row 7 allows padding only up to the minimum frame of 60 bytes. A frame with
an 802.1Q tag whose EtherType after the tag is 0x8100 again fails row 2.

7.3 Leg buffer and descriptor queue
-----------------------------------

Each leg stores the datagrams of its frames, without the L2 header and without
padding, in a leg buffer of 512 beats of 64 bytes, each datagram from the
start of a beat. A datagram occupies ⌈TL/64⌉ beats from its first beat until
the buffer writer has read its last beat from the leg buffer, or has dropped
it. For each good frame a descriptor, holding the leg, the key, seq, ts, ssrc,
TL and the arrival time, enters the leg's descriptor queue of 256 entries at
the frame's last beat.

8 Flow lookup
=============

8.1 Key and hashes
------------------

The lookup key is 49 bits wide: {leg, destination IPv4 address, destination
UDP port}. Bit 0 of the key is bit 0 of the port, bits 47:16 hold the address
and bit 48 the leg. The table has four ways of 1,024 entries. Each way *w* has
a separate H3 hash, a constant matrix of 49 rows Q_w[i] of 10 bits. The index of
a key in way *w* is the XOR of the rows Q_w[i] over every key bit *i* that is
1, so the key 0 has index 0 in all ways. The matrices are given below.

.. include:: h3_table.rst

8.2 Match and join
------------------

An entry holds a valid bit, a key and a flow number. A descriptor's key is
looked up in the four ways at once, at the indexes of Section 8.1. The
descriptor hits the flow of the lowest-numbered way whose entry is valid and
holds the key. A descriptor that matches no entry is a miss. It is counted in
RXC_LOOKUP_MISS of its leg and dropped.

The lookup takes one descriptor per cycle. The descriptors of one leg are
taken in the order of their frames. A descriptor reaches the lookup 6 cycles
after the last beat of its frame on either leg, or later when earlier
descriptors of its leg are still waiting. When both legs have a descriptor
waiting, the legs alternate.

8.3 Staging and commit
----------------------

Software changes the table only through the stage (Section 4.5). A COMMIT
holds lookups off for at most 8 cycles and writes the staged entries in that
time, so each lookup sees the table entirely as it was before the commit or
entirely as it is after it. A batch of up to 8 entries can therefore move a
key between ways (a cuckoo move sequence of up to seven displacements and one
new key) without any lookup missing it. An entry written with VALID clear is
deleted. Software chooses the way and index of each key, using LK_HASH01 and
LK_HASH23, and must not place one key in two valid entries.

9 Merge
=======

9.1 Flow state
--------------

The merge decides, for each packet that hits a flow, whether it is written
to the flow's ring. It processes one event per cycle, a packet or a flow
command from the lookup or a FREE from the egress, playout or shaper, and
keeps for each flow the state listed below. In this section N is the ring
size 2^RING_LOG2 of the flow and K is the resync run length
min(max(RESYNC_K, 1), N). RESYNC_K of 0 acts as 1, and a ring smaller than
RESYNC_K resyncs after N candidates, so that the packet of a resync, which
maps to H + K, lands in the window once B has passed H.

======== ===== ================================================================
Name     Bits  Meaning
======== ===== ================================================================
enabled  1     The flow is enabled
started  1     A START packet has been accepted since ENABLE
S        32    Current SSRC
O        16    Current sequence offset
H        32    Highest extended sequence number that passed the window test
B        32    Window base, all extended sequence numbers below it are done
prev     1     A resync has occurred since ENABLE
S'       32    Previous SSRC
O'       16    Previous sequence offset
R        32    Resync point, H + 1 at the last resync
Tr       64    Arrival time of the packet that caused the last resync
HL[l]    32    Highest extended sequence number of leg *l*, or none
Tw[l]    64    Arrival time of the last in-window packet of leg *l*, or none
run[l]   52    Resync run of leg *l*: SSRC, last seq and count, or empty
======== ===== ================================================================

ENABLE sets enabled and clears the other fields (started and prev to 0, the
runs to empty, HL and Tw to none). DISABLE clears enabled.

9.2 Sequence extension
----------------------

Extended sequence numbers are 32 bits wide and are compared serially. A
number *a* is below *b* when (*a* − *b*) mod 2^32 is 2^31 or more, and
*a* − *b* is taken mod 2^32. The extended sequence number of a packet is

    ext = H + sign_extend16((seq + O − H) mod 2^16)

in 32-bit arithmetic, where sign_extend16 reads its 16-bit argument as a
signed number. The merge measures time by the arrival times of the packets,
not by ``now``. Its time differences are signed, so a packet that arrived
before a stored time is within any window that starts at that time.

9.3 Decisions
-------------

The merge takes the first decision of the table below whose condition holds.
A packet that reaches row 3 or a later row is counted in FLC_RECEIVED of
its flow and leg.

.. list-table::
   :header-rows: 1
   :widths: 5 40 40 15

   * - Row
     - Condition
     - Decision
     - Counter
   * - 1
     - The lookup missed
     - Dropped
     - RXC_LOOKUP_MISS
   * - 2
     - The flow is not enabled
     - Dropped
     - RXC_DISABLED
   * - 3
     - The flow is not started
     - The packet is the START. S = ssrc, O = 0, ext = sign_extend16(seq),
       H = B = ext and started is set. The packet goes to the slot manager
       flagged START.
     - FLC_ACCEPTED
   * - 4
     - prev is set, arrival − Tr < STALE_WINDOW, and either S' ≠ S and
       ssrc = S', or S' = S and (R − seq − O') mod 2^16 is between 1 and N
     - Stale, dropped
     - FLC_STALE
   * - 5
     - ssrc ≠ S
     - Resync candidate, dropped unless it causes a resync
     - none beyond FLC_RECEIVED
   * - 6
     - ext below B
     - Late, dropped. A resync candidate when B − ext ≥ N.
     - FLC_LATE
   * - 7
     - ext − B ≥ N
     - Too far, dropped. A resync candidate only when ext − H ≥ N.
     - FLC_TOO_FAR
   * - 8
     - Otherwise, in window
     - H = serial maximum of H and ext, Tw[leg] = arrival, run[leg] emptied.
       The packet goes to the slot manager.
     - Section 10.2

A packet dropped at rows 1 to 7 frees its leg buffer space and nothing else.
The stale test of row 4 uses the previous SSRC only when it differs from the
current one, and the previous offset only when it does not, so after a
resync to a new SSRC the packets of the new stream are never stale. Both
tests end STALE_WINDOW after the resync.

9.4 Resync
----------

A resync adopts a new mapping from RTP sequence numbers to extended sequence
numbers when a sender has restarted or the stream has jumped. Each leg keeps
a separate run of resync candidates. A candidate of leg *l* changes run[l] as
follows:

- When the run holds the candidate's SSRC and its last seq is seq − 1
  (mod 2^16), the run is extended. Its last seq becomes seq and its count
  min(count + 1, K).
- When the run holds the candidate's SSRC and its last seq equals seq, the
  run is unchanged.
- Otherwise the run restarts with the candidate, with count 1.

Packets that are not candidates leave the runs unchanged, except that an
in-window packet empties the run of its leg (row 8). A too-far packet with
ext − H < N is dropped as too far and touches no run. B waits for each
released packet until the egress has read it, so packets that follow H
without a gap can be too far while the regulator holds the flow, and a
resync would then map their copies on the lagging leg onto numbers already
taken. A packet with a new SSRC is a candidate wherever it maps.

A candidate that extends or restarts its run so that the count equals K
causes a resync, with one exception. A late candidate (row 6) whose ssrc
equals S causes a resync only if the other leg has had no in-window packet
for LEG_HOLDOFF, that is when Tw of the other leg is none or arrival − Tw ≥
LEG_HOLDOFF. Otherwise it is dropped as late and the run keeps the count K,
so the next candidate that extends the run tests again. Runs of new-SSRC
candidates and of too-far candidates resync without this test.

A resync performs the steps below, in which H is the value before the resync:

1. S' = S, O' = O, R = H + 1 and Tr = arrival, and prev is set.
2. S = ssrc and O = (H + K − seq) mod 2^16, so the packet maps to ext = H + K.
3. Both runs are emptied, and HL of both legs is set to none.
4. FC_RESYNC is counted.

The packet is then decided again at rows 7 and 8 with its new ext. It is
normally in window and goes to the slot manager flagged RESYNC. The K − 1
packets before it in the run map to H + 1 to H + K − 1, so copies of them that
arrive later on the other leg fall into the window. Packets of the old stream
already written play out first.

If ext − B ≥ N, the outcome depends on whether the flow holds a claimed slot
(Section 10.1). A claim or a FREE of the flow that the merge has decided and
the slot manager has not yet applied counts as a claimed slot:

- When the flow holds no claimed slot, it restarts at the packet. B = ext,
  and the packet is decided at row 8 against the new B (H = ext, Tw[leg] =
  arrival, the run of its leg emptied) and checked against HL as Section 9.5
  gives. It goes to the slot manager flagged START and RESYNC, so that the
  playout sets P = ext (Section 11.2) and anchors its time map at the
  packet. Copies of the K − 1 packets before it in the run are then below B
  and dropped as late.
- Otherwise the packet is dropped and counted in FLC_TOO_FAR, and the resync
  stands with H and B unchanged.

A flow that holds no claimed slot has no packet on its way to the memory,
stored at the playout, waiting in the shaper or being read, and every packet
that P passed has been read, so B = P and nothing below the new B is still
due. A flow that still holds a slot moves B or frees the slot when that
packet is read or discarded. A slot is held until the FREE of its packet
reaches the merge, after the packet's read or, for a failed write, after the
write response, so the packet at which a flow restarts depends on the memory
latency (Section 16). Until then a standing resync repeats with every K
candidates of the new stream.

9.5 Per-leg loss and out of order
---------------------------------

Each packet whose final decision is made at row 3, 6 or 8 (the packet of a
resync included) is checked against HL of its leg:

- When HL is none, HL = ext.
- When ext is above HL, FLC_LOST is increased by min(ext − HL − 1, 65535) and
  HL = ext.
- Otherwise FLC_OUT_OF_ORDER is increased by 1.

9.6 Window base and FREE
------------------------

A FREE event returns one slot, or under a mask up to 64 slots of one 64-slot
word, to the flow. It carries an advance flag. A FREE with advance set makes
B = max(B, ext + 1), a serial maximum. Apart from START, only the restart of
an empty flow (Section 9.4) also changes B. Only the egress sets the advance flag, on the FREE of each packet it
has read, a packet with a read error included. The FREEs of the playout
(discards and flushes) and of the shaper (discards on disable) carry advance
clear.

A discard below the play pointer P needs no advance. After START, P passes a
number only by releasing it, by skipping it for a later packet that it
releases, or at the START write of a restart, and the egress FREE of that
later packet moves B past the number. At a restart B runs ahead of P until
the START write is stored, and nothing of the flow lies between them. B therefore
never passes a packet that is still due, including a released packet that
waits in the shaper. The merge takes a FREE in every cycle in which it takes
no packet or command.

10 Slot manager and packet memory
=================================

10.1 Ring and slot index
------------------------

Each flow owns a ring of N slots that starts at slot RING_BASE. The slot of a
packet is RING_BASE + (ext mod N). Each slot has a claimed bit and a lap bit,
which stores bit RING_LOG2 of the ext that claimed it. The claimed count of a
flow is the number of its claimed slots.

10.2 Claim, duplicate and overrun
---------------------------------

A packet that the merge passes to the slot manager is decided as listed below.

=================================== =========== ================================
Slot state                          Outcome     Counter
=================================== =========== ================================
Not claimed                         Accepted    FLC_ACCEPTED
Claimed, lap bit = ext[RING_LOG2]   Duplicate   FLC_DUPLICATE
Claimed, lap bit ≠ ext[RING_LOG2]   Overrun     FLC_OVERRUN
=================================== =========== ================================

An accepted packet claims the slot, stores its lap bit and adds one to the
claimed count. A duplicate or overrun packet is dropped, and an overrun slot
still holds ext − N. A FREE clears the claimed bits it names and subtracts
their number from the claimed count.

10.3 Packet memory writes
-------------------------

Each accepted packet is written to its slot (Section 3.4) in the order in
which the merge decided it, and the completions reach the playout in that
order. A write answered with SLVERR or DECERR counts GC_WRITE_ERROR, sets
IRQ_STATUS bit WRITE_ERROR, and the playout discards the packet.

11 Playout
==========

11.1 Time map
-------------

The playout maps each packet's RTP timestamp ts to a time of ``now`` with a
per-flow anchor (As, At). As is an RTP timestamp and At a time with 40
fraction bits. TICK is the flow's tick in 16.40 fixed point. The playout maps
each written packet that does not carry the error flag, in the order of
completion, including a packet that it then discards (Section 11.2), as
follows:

1. A packet flagged START or RESYNC, or the first packet mapped since ENABLE,
   sets the anchor to (ts, arrival), and mapped = arrival.
2. Otherwise Δ = ts − As is read as a signed 32-bit number. If \|Δ\| ≥ 2^24,
   the anchor is set to (ts, arrival), mapped = arrival, and FC_TS_JUMP is
   counted.
3. Otherwise mapped = At + Δ × TICK, exact with 40 fraction bits. If
   \|mapped − arrival\| > MAP_LIMIT, in either direction, the anchor is set to
   (ts, arrival), mapped = arrival, and FC_TS_JUMP is counted.
4. Otherwise, if \|Δ\| ≥ 2^20, the anchor is set to (ts, mapped) with its
   fraction, so no rounding error accumulates.

The deadline of the packet is ⌈mapped⌉ + DELAY, where DELAY is below 2^30 ns.
ENABLE clears the anchor.

11.2 Storage and discards
-------------------------

The playout handles the completed writes, and the flow commands among them,
in order. The checks are made in the order of the table below.

=========================== ============================================ ==============
Write                       Outcome                                      Counter
=========================== ============================================ ==============
ENABLE command              P none, anchor and timer cleared, the        none
                            playout holds the flow's two credits
DISABLE command             The present slots of the ring are returned    FC_FLUSHED
                            by word FREEs, the timer is cleared and the
                            flow disabled at the playout
Of a flow disabled there    Discarded, FREE                              FC_DISCARDED
Flagged START               P = ext, then the rows below apply           none
ext below P                 Discarded, FREE                              FC_DISCARDED
Error flag set              Discarded, FREE                              FC_DISCARDED
Otherwise                   Stored with the slot present and its         none
                            deadline and length kept, the flow is
                            evaluated
=========================== ============================================ ==============

P is the play pointer, the lowest extended sequence number that the playout
may still release. FC_FLUSHED counts each flushed slot. A START write sets P
even when it carries the error flag, and the numbers it passes over are not
counted in FC_SKIPPED.

FC_DISCARDED counts written packets, not sequence numbers. A discard below P
returns its slot with advance clear, so while B is still below the number, a
later copy of it from either leg is accepted, written and discarded again,
and FC_DISCARDED counts the number twice.

11.3 Release
------------

The playout evaluates a flow when it stores a write of the flow, when the
flow's credits return and when the flow's timer expires. An evaluation looks
for c, the lowest present extended sequence number in [P, P + N).

- If the playout holds a credit and now ≥ deadline(c), it releases c to the
  shaper with the credit. The numbers from P to c − 1 are skipped and counted
  in FC_SKIPPED, P = c + 1, the slot is no longer present, and the release
  time is ``now``.
- If now < deadline(c), the timer of the flow is set to deadline(c), replacing
  any earlier setting. It expires in the first cycle in which now ≥ its time.
- Otherwise the flow waits for a credit.

A missing sequence number is therefore skipped only when the deadline of the
next present packet has passed, and a missing packet that is stored before
then is released first, at its own deadline. The shaper's regulator buffer
has two places per flow (REG_PLACES), and the playout holds one credit for
each free place, two after ENABLE. It releases at most one packet per
credit, a credit comes back when a packet leaves the regulator buffer for
the scheduler, and a release that leaves the flow a credit evaluates the
flow again.

12 Shaper
=========

12.1 Regulator and entry
------------------------

The shaper follows the GCRA traffic shaper of "An ATM Traffic Shaper for
Delay-Sensitive and Delay-Insensitive VBR Services", Sections 3.2 and 3.3. Its
time slot becomes one nanosecond, and the interval charged after a packet is
that packet's frame length L times the flow's rate. L is TL + 14, or TL + 18
when VLAN_EN is set. Each flow has a regulator buffer for two released
packets, which enter the scheduler in release order, and GCRA state, which is
TDT with 32 fraction bits and an integer G.

The older packet in a flow's regulator buffer enters the scheduler at the eligible
time ET. ET is the first integer ``now`` at or after max{release time, G} at
which the flow has no packet in the scheduler, and not before the regulator
has finished the flow's previous departure (Section 12.4). The first packet
after ENABLE has no G. At entry the packet gets its due date. For the first
packet after ENABLE, TDT = ET and due = ET + δ. For a later packet
due = max{⌈TDT⌉, ET + δ}, which is ET + max{TDT − ET, δ} rounded up. At entry
one of the flow's credits returns to the playout. δ is computed when the
flow's parameters are written, from the nominal length:

    δ = max{0, min{⌊L_nom × RATE_T⌋ − ⌈L_nom × RATE_X⌉ + 1, TAU}}

12.2 Departure and GCRA update
------------------------------

When a packet of frame length L departs at the integer time ADT, the
regulator updates the flow's state:

    TDT = max{ADT, TDT} + L × RATE_T

    G = max{ADT + ⌈L × RATE_X⌉, ⌈TDT − TAU⌉} − λ

λ is a constant of the design (LAMBDA_NS, 20 ns), the shortest time from
entry to departure through the EDD queue. It takes the place of the one slot
that the reference document subtracts in its eligible time. A packet in the
EDD queue departs no sooner than λ after an entry at or after G, and a packet
in a bypass register no sooner than G + λ (Section 12.3), so no packet departs
earlier than GCRA allows. A departure with ADT > due is overdue, counted in
FC_OVERDUE and sets IRQ_STATUS bit OVERDUE.

12.3 Scheduler and port pacer
-----------------------------

The scheduler holds at most one packet per flow, either in the EDD queue or
in one of two bypass registers. An extraction removes the packet that comes
first in the order {class, due, entry order} among the packet shown at the
root of the EDD queue and the packets in the bypass registers. Class I comes
before class II, then the earlier due date, then the earlier entry. Packets
enter one at a time, so entry order is total.

An entering packet takes a bypass register when one is free, and enters the
EDD queue otherwise. A register is free for an entry of cycle e when its
packet was extracted in cycle e or earlier, and register 0 is taken when both
are free. A packet in a bypass register stays there until it is extracted.
A packet that entered the EDD queue in cycle e is shown at the root from
cycle e + 10, among the packets of the queue, and until then it is not
compared with any other packet.

Entry order is the order of the regulator's tests that find the packets
eligible (Section 12.5). A packet that is eligible when its RELEASE is tested
enters in that test, so such packets enter in the order in which their
RELEASEs were accepted, whatever their flow numbers. A packet
that waits for its eligible time enters from the near register or the
regulator timer, and the order in which waiting packets of different flows
enter is free: it need not be the order of their eligible times, of their
RELEASEs or of their flow numbers. The playout releases the packets of
different flows that fall due at the same time one at a time, in an order
that is free as well. Packets of different flows released at the same time
with equal due dates therefore leave in an order that is not specified.

An extraction in cycle t takes the first of the candidates below, and none
when that first candidate is held:

=========================== ============================================ ===========================
Candidate                   Candidate in cycle t                         Held while
=========================== ============================================ ===========================
Root of the EDD queue       Shown at the root in cycle t                 It entered in cycle t − 10,
                                                                         or now < ET + λ
Packet in a bypass register It entered in cycle t − 2 or before, now ≥   Never
                            G + λ, and t ≥ q + 11 (see below)
=========================== ============================================ ===========================

For a packet in a bypass register, G is the flow's G after its previous
departure, so G + λ = max{ADT + ⌈L × RATE_X⌉, ⌈TDT − TAU⌉} of that
departure, also when the packet entered at the departure's own test before G
was written. The first packet after ENABLE has no G. q is the last cycle
before the packet's entry in which a packet entered the EDD queue, so a
packet that entered a register never leaves ahead of a packet that entered
the queue before it and is not yet compared. A packet in a register whose
hold has not ended is not a candidate, so it does not hold back the root or
the other register.

An extraction may start only when now ≥ next_start and the egress is ready,
and at most one starts in any EXTRACT_CYCLES = 4 cycles. The order between
a bypass register and the root is taken one cycle ahead, from the root that
the queue will show next. A packet that entered a register in cycle e is
ordered against the root of cycle e + 1 instead, so no extraction starts in
cycle e + 2 when the root of e + 2 differs from the root of e + 1 (another
packet, or a packet where none was shown). Its ADT is ``now`` at extraction. The port pacer then advances,
keeping the fraction:

    next_start = max{next_start, ADT − 4} + (L + PORT_OVERHEAD) × PORT_RATE

The pacer keeps the scheduler from sending faster than the port over any
busy period. The 4 ns (PACER_SLACK_NS) cover the step of ``now``, so a
backlogged port is filled at its full rate although extractions fall on
whole cycles. next_start is zero after reset, and a change of PORT_RATE or
PORT_OVERHEAD applies from the next departure.

12.4 Limits of the shaper
-------------------------

After a departure in cycle c the regulator tests the flow's next waiting
packet with ``now`` of cycle c + 4, and G, TDT and the credit are written in
c + 6 (FLOW_LOOP_CYCLES = 6). An eligible packet enters in c + 4, takes a
bypass register when one is free, and can then be extracted from c + 6. The
two packets of a flow's regulator buffer can therefore leave in successive
port slots of 128-byte frames (5.68 cycles), the second up to 1.2 ns late
against the port, which the pacer's 4 ns absorb. The flow's next packet
waits for the credit round trip through the playout (about 24 cycles), so a
single flow is limited to 32 Mpps, and line rate at 128-byte frames
(84.5 Mpps) needs at least three flows.

A packet in the EDD queue can be extracted no sooner than 11 cycles after its
entry (22 to 33 ns), and one in a bypass register no sooner than 2 cycles
after it. The departure granularity is 33 ns: a packet that meets no other
packet in the scheduler and finds the port pacer and the egress ready
departs less than 33 ns after G + λ. The long-run rate of such a flow equals
1/RATE_T bytes per ns when TAU is at least 34 ns and L × RATE_T exceeds
⌈L × RATE_X⌉ by at least the departure granularity. With a smaller TAU the
recursion drops the rounding of each late departure, as it does in the
reference document.

12.5 Shaper timing
------------------

The shaper's timing is given below in cycles of ``clk_i`` for a testbench
that drives the shaper cycle by cycle. Cycle c is the cycle of the event
named in the first column.

============================================ ==================================
Event in cycle c                             Effect
============================================ ==================================
RELEASE or flow command accepted             Tested in the first free cycle
                                             from c + 10 that follows the test
                                             of the event accepted before it
RELEASE behind a waiting packet              Tested at the older packet's
                                             departure
Test that finds the packet eligible, or      Entry in cycle c, the credit in
timer entry                                  c + 2
Entry into a bypass register                 Extractable from cycle c + 2
Entry into the EDD queue                     Shown at the root from c + 10,
                                             extractable from cycle c + 11
Priority queue update accepted               Shown at the root from c + 9
Priority queue pop                           Root valid again from c + 4
Extraction (ADT = ``now`` in cycle c)        G, TDT and the credit at c + 6, the
                                             eligibility test of the flow's next
                                             packet uses ``now`` of cycle c + 4
Extraction                                   Next extraction no sooner than c + 4
============================================ ==================================

The regulator makes one test in each cycle. A cycle goes to the first of
three claimants in the following order. The departure test of a flow
extracted four cycles before comes first and takes its cycle even when the
flow has no packet waiting. An entry from the regulator timer comes second,
and a flow whose eligible time is less than 40 ns away waits in a near
register that is served before the timer queue. The head of the event queue
comes last. It holds RELEASEs and flow commands in the order of acceptance,
and a cycle is free for it when neither of the other two takes it. The
regulator learns whether a packet enters only four cycles after its test
starts, so a RELEASE whose packet is not eligible takes a cycle of its own as
well. The cycle of a timer entry has no fixed distance from the eligible
time, and Section 12.4 bounds the resulting departure.

In the following example flows A and B are in the scheduler and A is
extracted in cycle c, so its departure test takes cycle c + 4. A RELEASE of
B accepted in cycle c − 6 with the event queue empty is tested in c + 5 and
waits for B's departure. A RELEASE of an idle flow accepted in c − 5 is
tested in c + 6. If its packet is eligible it enters in c + 6 and its credit
returns in c + 8. A timer entry in the cycle due for a test delays that test
and every event behind it by one cycle in the same way.

The EDD key is {due[47:0], ~IDD[32:0]} under the class bit, compared
serially, so due dates in the scheduler must lie within 2^47 ns of each
other. Among equal due dates the larger IDD, which is the earlier entry of
the two, leaves first, and equal keys leave in flow order. The regulator
timer is keyed by the eligible time in 48 bits.

13 Egress
=========

13.1 Read
---------

Each departure is read from its slot as one burst (Section 3.4), in departure
order, and leaves the transmit port in that order. When the last beat of a
packet has been read, its slot is returned to the merge by a FREE with
advance set.

13.2 Rewrite
------------

The transmitted frame is a new L2 header of h' bytes (h' = 18 when VLAN_EN
is set, 14 otherwise) followed by the stored datagram with the changes below.
Datagram offsets are those of Section 7.1.

=============================== =============================================================
Bytes                           Content
=============================== =============================================================
Frame 0 to 5                    DST_MAC
Frame 6 to 11                   SRC_MAC
Frame 12 to 15 (VLAN_EN only)   0x8100, then PCP = VLAN_PCP, DEI = 0, VID = VLAN_VID
Frame h' − 2 to h' − 1          EtherType 0x0800
Datagram 1                      Bits 7:2 = DSCP, bits 1:0 (ECN) kept
Datagram 10 to 11               IPv4 header checksum recomputed over the rewritten header
Datagram 12 to 15               SRC_IP
Datagram 16 to 19               DST_IP
Datagram 20 to 21               SRC_PORT
Datagram 22 to 23               DST_PORT
Datagram 26 to 27               UDP checksum, updated as described below
Datagram 36 to 39               SSRC
=============================== =============================================================

The other bytes are sent as received, including TTL, identification, total
length, UDP length, the RTP sequence number and timestamp and the payload. The
frame length is L = TL + h', with no padding.

A received UDP checksum of zero is sent as zero. Any other checksum C is
updated incrementally as in RFC 1624, equation 3, over the eight 16-bit words
that change (the two words of each IPv4 address, both ports and the two words
of the SSRC). The new checksum is C' = ~(~C + Σ(~m + m')) in ones' complement
arithmetic, where m is the old and m' the new value of a word. A result C' of 0x0000 is sent as
0xFFFF.

13.3 Launch
-----------

When EGRESS_LATENCY is not zero, the first beat of a frame is held until
now ≥ ADT + EGRESS_LATENCY. A frame whose first beat is transferred in a later
cycle than the first cycle in which now ≥ ADT + EGRESS_LATENCY is a late
launch. It is counted in FC_LATE_LAUNCH and sets IRQ_STATUS bit LATE_LAUNCH.
Both data that arrives late from the packet memory and ``tready`` held low
can cause a late launch. When EGRESS_LATENCY is zero there is no hold and no late
launch. FC_TX_PACKETS and FC_TX_BYTES (L bytes) are counted when the last beat
is transferred.

While no late launch occurs, each first beat is transferred in the first
cycle in which now ≥ ADT + EGRESS_LATENCY, so the port reproduces the spacing
of the departures to within the step of ``now``. After a late launch the
frames that follow can be closer together than their departures.

13.4 Read errors
----------------

A packet with any read beat answered with SLVERR or DECERR is not
transmitted. It counts GC_READ_ERROR and sets IRQ_STATUS bit READ_ERROR, and
its slot is still freed when its last beat has been read.

14 Flow lifecycle
=================

14.1 Setup
----------

Software sets up a flow in three steps. It writes FLOW_PARAM0 to 17 and
FLOW_CMD WRITE while the flow is disabled and not busy. It then writes
FLOW_CMD ENABLE, and last it stages the flow's keys (one per leg) and commits
them.

The first packet that the merge takes after ENABLE is the flow's START. A
packet that hits the flow before ENABLE has reached the merge is counted in
RXC_DISABLED.

14.2 Delete
-----------

Software deletes a flow in three steps. It stages the removal of the flow's
keys, commits it and waits for COMMIT_DONE. It then writes FLOW_CMD DISABLE,
and last it waits until FLOW_STATUS.BUSY of the flow is clear. Only then may
the flow number, its ring or its keys be used again. The flow is busy while its DISABLE has not completed at the shaper, while its claimed
count is not zero, and while the shaper holds a packet of it in its regulator
buffer or its scheduler. A resync or a timestamp jump keeps the flow enabled
and leaves the GCRA state unchanged.

14.3 Command path
-----------------

ENABLE and DISABLE travel in order with the packets. The lookup places the
command into its output ahead of the descriptors still waiting. Each later
unit handles the command after the packets that reached it earlier and before
those that reach it later. The command acts in the units as listed below.

- The merge clears the flow state on ENABLE and enables the flow (Section
  9.1). On DISABLE it disables the flow, and each packet of the flow looked
  up after the DISABLE is counted in RXC_DISABLED.
- The buffer writer passes the command to the playout after the completion
  of all earlier writes.
- The playout acts as in Section 11.2.
- The shaper starts the flow's GCRA state afresh on ENABLE (Section 12.1). On
  DISABLE it discards the packets waiting in the flow's regulator buffer, at
  most two, and returns their slots by FREEs with advance clear, older first,
  and then completes the disable. A packet already in the scheduler departs normally and keeps the
  flow busy until then.

15 Reset and initialization
===========================

After reset each unit clears its memories that are read before they are
written (lookup valid bits, merge state and claimed bits, playout state and
present bits, shaper state and queues, counters). STATUS.INIT_DONE is set when
all of them have finished, within 16,384 cycles. The block is ready while
INIT_DONE and CTRL.RX_ENABLE are both set. A frame whose first beat arrives
while the block is not ready is dropped and counted in RXC_NOT_READY, and a
frame that is in progress when the block becomes ready is discarded to its
last beat and counted once in RXC_NOT_READY. After reset, the beats received
up to the first beat with ``tlast`` are treated as one such frame. Whether the
block is ready is decided at the first beat of a frame, so clearing
RX_ENABLE does not affect a frame already in progress.

Register accesses are answered normally from the first cycle after reset,
with reset values. FLOW_CMD and LK_CMD are refused until INIT_DONE is set.

A reset abandons all transfers in progress. The block must not receive an
AXI4 response to a transaction issued before the reset, so the DRAM
interconnect must be reset with the block. A frame on the transmit port is
cut without its last beat, and an AXI4-Lite access in progress is not
answered. The transmit MAC and the AXI4-Lite master must therefore share the
reset or drop what was in progress.

16 Concurrent requests
======================

The table below gives the outcome wherever two requests meet on one address
or resource, or states that their order is free.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Copies of one sequence number on both legs in the same cycle
     - They reach the merge in consecutive cycles in round-robin order. The
       first is decided normally (accepted when its slot is free), and the
       second is counted as a duplicate. Which leg's copy is first is free.
   * - Two packets of one flow, or a packet and a FREE of one flow, in
       consecutive cycles at the merge
     - Each sees the other's update of the flow state and of the claimed
       bits.
   * - A FREE and a packet on the same slot word in consecutive cycles
     - Each sees the other's update.
   * - The last FREE of a flow and the resync of Section 9.4 whose packet
       lands beyond the window
     - The flow restarts at the first such resync decided after the last
       FREE is applied. Which packet of the new stream that is depends on the
       memory latency and is free.
   * - A packet or command and a FREE in the same cycle at the merge
     - The packet or command is taken first, the FREE in a later cycle.
   * - FREEs from the egress, playout and shaper in the same cycle
     - Taken one per cycle. Their order is free and does not change B or the
       claimed bits.
   * - Descriptors waiting on both legs
     - Taken alternately, one per cycle. Which leg goes first after an idle
       cycle is free.
   * - A lookup COMMIT and lookups
     - Lookups are held off for at most 8 cycles. Each lookup sees the table
       entirely before or entirely after the commit.
   * - ENABLE or DISABLE and descriptors waiting in the lookup
     - The command is placed ahead of the descriptors not yet looked up.
   * - A DISABLE and packets of the flow in flight
     - Packets looked up before the DISABLE are handled as for an enabled
       flow until the playout, where the DISABLE flushes those still present.
       The packets in the regulator buffer are discarded, and one in the
       scheduler departs. Packets looked up after the DISABLE are counted in
       RXC_DISABLED.
   * - FLOW_CMD WRITE or ENABLE to an enabled or busy flow, or DISABLE to a
       disabled flow
     - Refused, REFUSED and CFG_REFUSED set.
   * - A FLOW_CMD while one is pending, or an LK_CMD while LK_STATUS.BUSY is
       set
     - Refused.
   * - A CNT_CMD while CNT_STATUS.BUSY is set
     - Ignored.
   * - A counter read or clear and increments of that counter
     - The value returned includes all events that entered the counter
       pipeline before the read. A clear loses no event that enters after
       it, and those events count from zero.
   * - An event that sets an IRQ_STATUS bit and a write of 1 that clears it,
       in the same cycle
     - The bit stays set.
   * - An AXI4-Lite read and write presented in the same cycle
     - The write is served first, so a read of the same register returns the
       written value.
   * - A write to FLOW_PARAM, FLOW_SEL or CNT_SEL while a command that uses
       it is pending
     - The pending command keeps the values it was started with. A FLOW_CMD
       READ overwrites FLOW_PARAM when it completes.
   * - A WRITTEN, a credit return, a timer expiry and the evaluation after
       a release of one flow
     - Handled in one in-order pipeline, so no stored packet is missed by an
       evaluation, and their order is free. A packet stored within 7 cycles
       after an evaluation that releases a later packet whose deadline has
       passed may be released first or discarded below P, depending on that
       order. Its own deadline has passed in both cases.
   * - A write that clears CTRL.RX_ENABLE and a frame in progress
     - The frame is finished normally. Frames that start later are counted
       in RXC_NOT_READY.
   * - An AXI4-Lite access in the first cycle after reset
     - Accepted and answered with reset values.
   * - A frame in progress when reset ends
     - Discarded to its last beat and counted once in RXC_NOT_READY.

17 Guarantees and limitations
=============================

17.1 Guarantees
---------------

With a configuration that follows Sections 4 and 14, the block guarantees the
properties below:

- Within a flow, each extended sequence number is transmitted at most once,
  and in ascending order.
- A packet that reaches either leg while its flow is enabled, is not stale
  and falls inside the window [B, B + N) at the merge is transmitted,
  provided its write completes before P passes it. The exceptions are a DRAM
  error, an overflow drop, a disable, and a slot that is still claimed by a
  packet below B whose discard has not yet reached the merge (Section 17.2).
  P passes a missing sequence number only when the deadline of the next
  present packet has passed.
- The departures of each flow conform to GCRA(X, 0) and GCRA(T, τ) at the
  flow's fixed-point values, where the spacing after a packet of length L is
  L × RATE_X and L × RATE_T. For consecutive departures k − 1 and k,
  ADT(k) − ADT(k − 1) ≥ L(k − 1) × RATE_X and ADT(k) ≥ TAT(k) − TAU, with
  TAT(1) = ADT(1) and TAT(k) = max{ADT(k − 1), TAT(k − 1)} + L(k − 1) × RATE_T.
  At most one packet of a flow is in the scheduler at any time. The transmit
  port conforms to within the step of ``now`` while no late launch occurs.
- Among the packets that are candidates for extraction (Section 12.3),
  class I leaves before class II, within a class the earliest due date
  leaves first, and equal due dates leave in entry order. A packet never
  leaves ahead of a better one that entered the scheduler before it, unless
  that one waits in a bypass register for G + λ.
- No slot is read before its write has completed, and no flow writes or reads
  a slot outside its ring.

17.2 Limitations
----------------

- A sender restart that keeps its SSRC and reuses sequence numbers inside the
  window of the old stream cannot be told apart from the old stream.
- For STALE_WINDOW after a resync that kept the SSRC, a packet of the new
  stream that maps under the previous offset to within N below the resync
  point is dropped as stale.
- A slot stays claimed until the FREE of its packet reaches the merge. A
  packet whose write completes after P has passed it is discarded, and its
  slot returns only then. When the later packet for which P skipped it has
  already been read, B has moved past it, and a packet N or 2N above it that
  maps to the same slot is dropped as an overrun or a duplicate. This needs
  a write that is still on the way while the flow advances by N packets and
  the later packet is read. The protocol model of the slot lifecycle (make
  model) reaches this case.
- When none of the numbers B to B + N − 1 reaches the playout, because each
  was lost on both legs or its write failed, and H ≥ B + N − K, P and B
  cannot move and every later packet is too far. The flow is then empty, and
  the next resync restarts it at its packet (Section 9.4). A stream that
  keeps its SSRC loses H − B packets (N − K to N − 1) as too far before the
  K candidates of that resync, and the K − 1 packets before the restart are
  not sent, even when a copy of one arrives later on the other leg.
- A resync whose packet lands beyond the window while the flow still holds a
  slot stands without moving B. The new stream is dropped as too far until B
  comes within N of it, and the numbers between are then skipped by the
  playout, or until the flow is empty and a further resync restarts it.
- A resync needs K consecutive numbers on one leg. A stream whose legs each
  carry fewer than K consecutive numbers (a sender that alternates between
  the networks, with RESYNC_K of 2 or more) does not resync, and after a
  stall as above transmits nothing until one leg carries K consecutive
  numbers.
- A START or RESYNC write that carries the error flag is not mapped (Section
  11.1), so the next packet is mapped against the anchor of the old stream
  and normally counts FC_TS_JUMP.
- A single flow cannot exceed 32 Mpps (Section 12.4).
- A flow with TAU = 0, or with RATE_X equal to RATE_T, gets due dates equal
  to G + λ while it is backlogged. No path through the scheduler departs
  exactly then, so most of its packets leave one to three ns after their due
  dates and count in FC_OVERDUE.
- A leg that lags the other by N or more can take over a flow only after the
  other leg has delivered no in-window packet for LEG_HOLDOFF. Its packets
  then map above H, so packets that the other leg had already delivered are
  sent again under new extended sequence numbers.
- FLC_LOST adds at most 65,535 for one packet.

18 Performance
==============

The targets below hold at 480 MHz against a packet memory with 500 ns read
latency.

============================================== ===============================================
Target                                         Value
============================================== ===============================================
Line rate on both legs and the transmit port   Frames of 128 bytes and up (84.5 Mpps per
                                               port), with no drop caused by the pipeline
Reads outstanding                              64 (42 needed at 500 ns)
Writes outstanding                             128 (85 needed at 500 ns with both legs
                                               carrying new packets)
Scheduler extractions                          One in 4 cycles, 120 M/s (84.5 M/s needed)
Descriptors into the lookup                    One per cycle, 480 M/s (169 M/s needed)
Leg buffer and descriptor queue                A write stall of 1.5 µs at 128-byte frames
Single flow                                    32 Mpps
============================================== ===============================================

A write stall is ``m_axi_awready`` or ``m_axi_wready`` held low, or the
write responses held back. After a stall of 1.5 µs with new packets on both
legs at 147-byte frames, the writer needs about 22 µs at full load to return
the leg buffer space (a computed figure), so a second stall that comes
sooner can drop frames.
