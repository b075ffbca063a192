================================
PTP core interface specification
================================

1 Design
========

``sps_ptp_top`` keeps the chip's PTP hardware clock and timestamps the PTP
event messages of up to eight Ethernet ports. It taps the receive stream of
each port, sits inline in its transmit stream, inserts the origin timestamp
into one-step Sync messages, and disciplines the clock from one slave port
with a hardware servo, so no processor sits in the control loop. It serves a
boundary clock of the kind described in SMPTE ST 2059-2: PTP version 2
(IEEE 1588-2019) over UDP/IPv4 or directly over Ethernet, at most one 802.1Q
tag, the delay request-response mechanism, and one-step or two-step Sync.

Software keeps the protocol. It runs the best master clock algorithm, the
port states and Announce, and it builds every message that the ports send.
It reads the timestamp of every event message from one record queue, and it
can switch the servo off and steer the clock itself.

Each receive tap parses the frames of its port and stamps every event
message with the time of its first beat. Each transmit path stamps every
event message with the time at which its first beat leaves. Both send a
record of each event message to the record queue. The slave port's Sync,
Follow_Up and Delay_Resp and its own Delay_Req go to the matcher, which pairs
them into sync and delay samples for the servo. The servo filters the path
delay, steps the clock or steers its frequency, and tracks its lock state.
The clock advances the time of day (ToD) and the system time in every cycle
and drives a PPS output, one periodic output and the time outputs, and it
stamps two external event inputs.

The number of ports is the parameter PORTS, 1 to 8 (default 4). In this
document P stands for PORTS, and p for a port number from 0 to P − 1. The
core is independent of the protection switching engine (``sps_top``) of this
repository. Its ``sys_time_o`` has the format of the engine's ``sys_time_i``,
so the two blocks can be connected. The engine's time must not decrease, and
a reset of the core sets the system time to zero, so an engine fed from the
core must be reset whenever the core is.

2 Clock, reset and time
=======================

2.1 Clock
---------

All ports are synchronous to the rising edge of ``clk_i``, except
``ext_event_i``, which is asynchronous, and the assertion of ``rst_ni``. The
core is designed for 480 MHz, a period of 2.083 ns, and the reset value of
the nominal increment is the period at that frequency.

2.2 Reset
---------

``rst_ni`` is active low. Its assertion resets the core at once, and its
release takes effect through a synchronizer at the third rising edge of
``clk_i`` at which ``rst_ni`` is high. The core is in reset from the
assertion up to and including that edge. The first cycle after reset is the
cycle that follows it. The core has one clock domain and this one reset.

The reset sets every register to its reset value and clears every counter,
every interrupt status bit, the record queue and its latch, the matcher and
the servo, whose state becomes DISABLED. The ToD, the system time, the
frequency word and the epoch become zero, and the nominal increment takes
its reset value. The periodic output is disarmed.

In reset no port accepts a transfer. ``tx_in_axis_tready_o``,
``s_axil_awready_o``, ``s_axil_wready_o`` and ``s_axil_arready_o`` are low,
``tx_out_axis_tvalid_o``, ``s_axil_bvalid_o`` and ``s_axil_rvalid_o`` are
low, and ``irq_o``, ``pps_o``, ``perout_o`` and ``ptp_step_o`` are low.
``ptp_time_o`` and ``sys_time_o`` are zero. Beats on the receive taps and
edges on ``ext_event_i`` are ignored.

A receive tap cannot know whether a frame was in progress when reset ended.
It therefore ignores its beats from the first cycle after reset up to and
including the first beat with ``tlast`` high. These beats are not counted.
The first frame after reset is ignored even when the line was idle.

A transmit path may have cut a frame at its output, and the port logic may
be in mid-frame at its input. After reset the path takes input beats and
drops them up to and including the first beat with ``tlast`` high, and this
frame is counted once in TX_RESET_DROP. ``tx_in_axis_tready_o`` is low in
the first cycle after reset and then follows Section 9.1. The first beat at
the output is one abort beat (``tdata`` zero, ``tkeep`` with bit 0 alone
set, ``tlast`` and ``tuser`` high). It is presented from the second cycle
after reset and held until it is taken. The MAC ends a frame cut by the reset with it as an
errored frame, so the remainder of an interrupted frame can never leave
spliced to the start of another with a valid FCS. With the line idle the
abort beat is a one-byte errored frame that the MAC discards, and a reset
costs the first frame offered after it.

The control port accepts a request in the first cycle after reset and
answers it with the reset values. An access in progress when the reset is
asserted is not answered, so the AXI4-Lite master must share the reset or
abandon the access.

2.3 Time formats
----------------

The formats of times and corrections are listed below.

=================== ====== ==================================================
Quantity            Bits   Format
=================== ====== ==================================================
ToD                 110    Seconds (48, unsigned), nanoseconds (30, below
                           10^9) and fraction (32, in 2^-32 ns), on the PTP
                           timescale
Timestamp           94     Seconds (48), nanoseconds (30) and fraction (16,
                           in 2^-16 ns)
Epoch               4      Count of applied clock steps and writes, modulo 16
System time         80     Unsigned ns in 48.32 fixed point, modulo 2^80
``sys_time_o``      64     System time bits 79:16, ns in 48.16
Nominal increment   40     Unsigned ns per cycle in 8.32 fixed point
Frequency word      32     Signed, in 2^-32 ns per cycle
Latency correction  40     Signed ns in 24.16 fixed point, below 2^23 ns in
                           magnitude
Servo value         64     Signed ns in 48.16 fixed point, the format of the
                           PTP correctionField
PTP time on wire    80     secondsField (48) and nanosecondsField (32), IEEE
                           1588-2019, Section 5.3.3
=================== ====== ==================================================

ToD(c) denotes the ToD of cycle c and E(c) the epoch of that cycle. Every
timestamp, one-step insertion, PPS edge and periodic output match uses
ToD(c) of the cycle that its rule names. Section 7 defines ToD(c).

A timestamp of cycle c with the latency correction k is formed from ToD(c)
as follows, in exact integer arithmetic:

1. x = ns × 2^16 + ⌊frac / 2^16⌋ + k, and s = sec.
2. If x < 0, then x = x + 10^9 × 2^16 and s = s − 1. If x ≥ 10^9 × 2^16,
   then x = x − 10^9 × 2^16 and s = s + 1.
3. The timestamp is seconds s mod 2^48, nanoseconds ⌊x / 2^16⌋ and fraction
   x mod 2^16, with the epoch E(c).

Because \|k\| is below 2^23 ns, step 2 corrects at most one second. The
result equals the ToD plus the correction truncated to 16 fraction bits.

3 Ports
=======

3.1 Port list
-------------

The ports of ``sps_ptp_top`` are listed below. Widths are in bits. The
per-port signals are packed arrays with port p in the p-th slice.

===================== === ======= ===========================================
Port                  Dir Width   Description
===================== === ======= ===========================================
clk_i                 in  1       Clock
rst_ni                in  1       Reset, active low, asserted asynchronously
rx_axis_tdata_i       in  P × 512 Receive tap data, frame byte 0 of a beat in
                                  bits 7:0
rx_axis_tkeep_i       in  P × 64  Receive tap byte enables, contiguous from
                                  bit 0
rx_axis_tlast_i       in  P       Receive tap last beat of a frame
rx_axis_tuser_i       in  P       Receive tap MAC error flag, sampled with
                                  tlast
rx_axis_tvalid_i      in  P       Receive tap beat valid
tx_in_axis_tdata_i    in  P × 512 Transmit data from the port logic
tx_in_axis_tkeep_i    in  P × 64  Transmit byte enables from the port logic
tx_in_axis_tlast_i    in  P       Transmit last beat from the port logic
tx_in_axis_tuser_i    in  P       Transmit error flag from the port logic
tx_in_axis_tvalid_i   in  P       Transmit beat valid from the port logic
tx_in_axis_tready_o   out P       Transmit ready to the port logic
tx_out_axis_tdata_o   out P × 512 Transmit data to the MAC
tx_out_axis_tkeep_o   out P × 64  Transmit byte enables to the MAC
tx_out_axis_tlast_o   out P       Transmit last beat to the MAC
tx_out_axis_tuser_o   out P       Transmit error flag to the MAC
tx_out_axis_tvalid_o  out P       Transmit beat valid to the MAC
tx_out_axis_tready_i  in  P       Transmit ready from the MAC
ext_event_i           in  2       External event inputs, asynchronous,
                                  active on the rising edge, pulse and
                                  gap widths in Section 7.7
pps_o                 out 1       Pulse per second
perout_o              out 1       Periodic output
ptp_time_o            out 78      ToD of the cycle, seconds in bits 77:30 and
                                  nanoseconds in bits 29:0
ptp_step_o            out 1       High for one cycle after each applied step
                                  or write of the ToD
sys_time_o            out 64      System time, ns in 48.16
s_axil_awaddr_i       in  16      Register write address, in bytes
s_axil_awprot_i       in  3       Ignored
s_axil_awvalid_i      in  1       Register write address valid
s_axil_awready_o      out 1       Register write address ready
s_axil_wdata_i        in  32      Register write data
s_axil_wstrb_i        in  4       Register write strobes
s_axil_wvalid_i       in  1       Register write data valid
s_axil_wready_o       out 1       Register write data ready
s_axil_bresp_o        out 2       Register write response, OKAY or SLVERR
s_axil_bvalid_o       out 1       Register write response valid
s_axil_bready_i       in  1       Register write response ready
s_axil_araddr_i       in  16      Register read address, in bytes
s_axil_arprot_i       in  3       Ignored
s_axil_arvalid_i      in  1       Register read address valid
s_axil_arready_o      out 1       Register read address ready
s_axil_rdata_o        out 32      Register read data
s_axil_rresp_o        out 2       Register read response, OKAY or SLVERR
s_axil_rvalid_o       out 1       Register read data valid
s_axil_rready_i       in  1       Register read data ready
irq_o                 out 1       Interrupt, active high level
===================== === ======= ===========================================

3.2 Receive taps
----------------

Each receive tap observes a receive stream without ``tready``, so the core
takes a beat in every cycle in which ``tvalid`` is high. The stream has the
format of the engine's receive legs. A frame is the sequence of valid beats
up to and including the beat with ``tlast`` high. Byte i of a beat is
``tdata[8i+7:8i]``, and byte 0 of a frame is byte 0 of its first beat.
``tkeep`` is contiguous from bit 0 and all ones on every beat but the last.
The frame carries no FCS. ``tuser`` is sampled only on the last beat, where
it flags a MAC error. Beats of one frame may be separated by cycles in which
``tvalid`` is low. The tap has no output on the stream.

3.3 Transmit paths
------------------

Each transmit path is inline between the port logic (``tx_in``) and the MAC
(``tx_out``), with the byte order and ``tkeep`` rules of the receive taps.
``tuser`` is an error flag that travels with its beat. The port logic must
hold a beat stable while it waits for ``tready``, as AXI4-Stream requires,
and the path does the same at its output. Section 9 gives its timing.

3.4 Control port and interrupt
------------------------------

The control port is an AXI4-Lite slave with 16-bit byte addresses and 32-bit
data. It takes one write and one read at a time. ``irq_o`` is high while any
bit of IRQ_STATUS is set together with the same bit of IRQ_MASK.

4 Registers
===========

4.1 Register map
----------------

The registers are 32 bits wide and are listed below with their byte offsets.
Field bits not listed read 0. Values of 40 or more bits are split into a LO
register with bits 31:0 and a HI register with the bits above.

.. list-table::
   :header-rows: 1
   :widths: 12 20 7 12 49

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x50545031
     - [31:0] identification, "PTP1"
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:0] version 1.0
   * - 0x008
     - CONFIG
     - RO
     - PORTS
     - [3:0] PORTS, the number of ports
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [7:0] interrupt status (Section 6)
   * - 0x014
     - IRQ_MASK
     - RW
     - 0
     - [7:0] interrupt enable per status bit
   * - 0x020
     - CLOCK_CMD
     - WO
     - 0
     - [1:0] CMD, 0 SET, 1 STEP, 2 FREQ, 3 SNAPSHOT (Section 4.4)
   * - 0x024
     - CLOCK_SEC_HI
     - RW
     - 0
     - [15:0] operand seconds bits 47:32
   * - 0x028
     - CLOCK_SEC_LO
     - RW
     - 0
     - [31:0] operand seconds bits 31:0
   * - 0x02C
     - CLOCK_NS
     - RW
     - 0
     - [29:0] operand nanoseconds, below 10^9
   * - 0x030
     - CLOCK_FRAC
     - RW
     - 0
     - [31:0] operand fraction in 2^-32 ns
   * - 0x034
     - NOMINAL_INC_HI
     - RW
     - 0x00000002
     - [7:0] nominal increment, whole ns
   * - 0x038
     - NOMINAL_INC_LO
     - RW
     - 0x15555555
     - [31:0] nominal increment, fraction in 2^-32 ns
   * - 0x03C
     - FREQ
     - RW
     - 0
     - [31:0] frequency word operand of FREQ, signed
   * - 0x040
     - FREQ_MAX
     - RW
     - 0x01000000
     - [24:0] largest magnitude of the frequency word, at most 2^24
       (a larger value is refused)
   * - 0x044
     - EPOCH
     - RO
     - 0
     - [3:0] current epoch
   * - 0x048
     - SNAP_SEC_HI
     - RO
     - 0
     - [15:0] snapshot ToD seconds bits 47:32
   * - 0x04C
     - SNAP_SEC_LO
     - RO
     - 0
     - [31:0] snapshot ToD seconds bits 31:0
   * - 0x050
     - SNAP_NS
     - RO
     - 0
     - [29:0] snapshot ToD nanoseconds
   * - 0x054
     - SNAP_FRAC
     - RO
     - 0
     - [31:0] snapshot ToD fraction
   * - 0x058
     - SNAP_SYS_HI
     - RO
     - 0
     - [15:0] snapshot system time bits 79:64
   * - 0x05C
     - SNAP_SYS_MID
     - RO
     - 0
     - [31:0] snapshot system time bits 63:32
   * - 0x060
     - SNAP_SYS_FRAC
     - RO
     - 0
     - [31:0] snapshot system time bits 31:0
   * - 0x070
     - PPS_WIDTH
     - RW
     - 48,000
     - [15:0] width of the PPS pulse in cycles
   * - 0x080
     - PEROUT_CTRL
     - RW
     - 0
     - Write [0] ARM, [1] DISARM. Read [0] ARMED
   * - 0x084
     - PEROUT_SEC_HI
     - RW
     - 0
     - [15:0] start time seconds bits 47:32
   * - 0x088
     - PEROUT_SEC_LO
     - RW
     - 0
     - [31:0] start time seconds bits 31:0
   * - 0x08C
     - PEROUT_NS
     - RW
     - 0
     - [29:0] start time nanoseconds
   * - 0x090
     - PEROUT_PERIOD_NS
     - RW
     - 0
     - [31:0] whole ns of the period
   * - 0x094
     - PEROUT_PERIOD_FRAC
     - RW
     - 0
     - [15:0] NUM, [31:16] DEN, fraction of the period
   * - 0x098
     - PEROUT_WIDTH
     - RW
     - 0
     - [15:0] width of each pulse in cycles
   * - 0x0A0
     - EXT_CTRL
     - RW
     - 0
     - [0] ENABLE0, [1] ENABLE1, external event inputs enabled
   * - 0x0A4
     - EXT_CORR0_LO
     - RW
     - 0
     - [31:0] input 0 latency correction bits 31:0
   * - 0x0A8
     - EXT_CORR0_HI
     - RW
     - 0
     - [7:0] input 0 latency correction bits 39:32
   * - 0x0AC
     - EXT_CORR1_LO
     - RW
     - 0
     - [31:0] input 1 latency correction bits 31:0
   * - 0x0B0
     - EXT_CORR1_HI
     - RW
     - 0
     - [7:0] input 1 latency correction bits 39:32
   * - 0x100 + 0x20p
     - PORT_CTRLp
     - RW
     - 0
     - [0] RX_ENABLE, [1] TX_ENABLE, [2] ETHERNET, [3] UDP_IPV4,
       [4] ONE_STEP (Section 4.3)
   * - 0x104 + 0x20p
     - PORT_RX_CORR_LOp
     - RW
     - 0
     - [31:0] ingress correction bits 31:0
   * - 0x108 + 0x20p
     - PORT_RX_CORR_HIp
     - RW
     - 0
     - [7:0] ingress correction bits 39:32
   * - 0x10C + 0x20p
     - PORT_TX_CORR_LOp
     - RW
     - 0
     - [31:0] egress correction bits 31:0
   * - 0x110 + 0x20p
     - PORT_TX_CORR_HIp
     - RW
     - 0
     - [7:0] egress correction bits 39:32
   * - 0x200
     - SERVO_CTRL
     - RW
     - 0
     - [0] ENABLE, [1] STEP_IN_LOCK
   * - 0x204
     - SLAVE_PORT
     - RW
     - 0
     - [2:0] port of the matcher, below PORTS (a larger value is refused)
   * - 0x208
     - DOMAIN
     - RW
     - 0
     - [7:0] domainNumber of the matcher
   * - 0x20C
     - PARENT_ID_HI
     - RW
     - 0
     - [31:0] parent clockIdentity bits 63:32
   * - 0x210
     - PARENT_ID_LO
     - RW
     - 0
     - [31:0] parent clockIdentity bits 31:0
   * - 0x214
     - PARENT_PORT
     - RW
     - 0
     - [15:0] parent portNumber
   * - 0x218
     - OWN_ID_HI
     - RW
     - 0
     - [31:0] own clockIdentity bits 63:32
   * - 0x21C
     - OWN_ID_LO
     - RW
     - 0
     - [31:0] own clockIdentity bits 31:0
   * - 0x220
     - OWN_PORT
     - RW
     - 0
     - [15:0] own portNumber
   * - 0x224
     - SERVO_KP
     - RW
     - 25,655
     - [15:0] proportional gain kp
   * - 0x228
     - SERVO_KI
     - RW
     - 10,995
     - [15:0] integral gain ki
   * - 0x22C
     - SERVO_SHIFT
     - RW
     - 0x00000218
     - [5:0] GAIN_SHIFT S (24 at reset), [10:8] FILTER_SHIFT F (2 at reset)
   * - 0x230
     - STEP_THRESHOLD
     - RW
     - 20,000
     - [31:0] step threshold in ns
   * - 0x234
     - LOCK_THRESHOLD
     - RW
     - 100
     - [31:0] lock threshold in ns
   * - 0x238
     - UNLOCK_THRESHOLD
     - RW
     - 1,000
     - [31:0] unlock threshold in ns
   * - 0x23C
     - OUTLIER_THRESHOLD
     - RW
     - 1,000
     - [31:0] delay outlier threshold in ns
   * - 0x240
     - LOCK_COUNT
     - RW
     - 16
     - [7:0] offsets within the lock threshold needed for LOCKED
   * - 0x244
     - HOLDOVER_TIMEOUT
     - RW
     - 1,953,125
     - [31:0] holdover timeout in units of 1,024 ns (2 s at reset)
   * - 0x248
     - INITIAL_DELAY
     - RW
     - 0
     - [31:0] delay in ns used before the delay filter loads
   * - 0x260
     - SERVO_STATUS
     - RO
     - 0
     - [2:0] STATE (0 DISABLED, 1 UNLOCKED, 2 LOCKING, 3 LOCKED,
       4 HOLDOVER), [3] FILTER_LOADED
   * - 0x264
     - SERVO_OFFSET_HI
     - RO
     - 0
     - [31:0] last offset bits 63:32
   * - 0x268
     - SERVO_OFFSET_LO
     - RO
     - 0
     - [31:0] last offset bits 31:0, as held by the last read of
       SERVO_OFFSET_HI
   * - 0x26C
     - SERVO_DELAY_HI
     - RO
     - 0
     - [31:0] delay D of the last offset, bits 63:32
   * - 0x270
     - SERVO_DELAY_LO
     - RO
     - 0
     - [31:0] delay D of the last offset, bits 31:0, as held by the last
       read of SERVO_DELAY_HI
   * - 0x274
     - SERVO_FREQ
     - RO
     - 0
     - [31:0] frequency word f (Section 12.1)
   * - 0x278
     - SERVO_INTEGRAL
     - RO
     - 0
     - [31:0] integral term i
   * - 0x300 + 4k
     - RECORD_WORDk
     - RO
     - 0
     - Record word k, k = 0 to 7 (Section 10.2)
   * - 0x320
     - RECORD_STATUS
     - RO
     - 0
     - [8:0] COUNT of records in the record queue
   * - 0x400 + 0x40p + 4i
     - port counter i of port p
     - RW
     - 0
     - [31:0] count, i = 0 to 12 (Section 5)
   * - 0x600 + 4i
     - core counter i
     - RW
     - 0
     - [31:0] count, i = 0 to 19 (Section 5)

4.2 Access rules
----------------

Bits 1:0 of the address and ``s_axil_awprot_i`` and ``s_axil_arprot_i`` are
ignored. The write strobes select the bytes of a read-write register that a
write replaces, and the bits of IRQ_STATUS that it may clear. A write to
CLOCK_CMD or PEROUT_CTRL acts only when strobe 0 is set. A write to a
read-only register or field, including the record words, is ignored and
answered with OKAY. A read of CLOCK_CMD returns 0. An offset that holds no
register, including the registers and counters of ports p ≥ PORTS, is
answered with SLVERR, and a read of it returns 0.

The writes below are refused. A refused write is answered with SLVERR and
has no effect.

- CLOCK_CMD SET or STEP while CLOCK_NS is 10^9 or more.
- CLOCK_CMD FREQ while SERVO_CTRL.ENABLE is set.
- FREQ_MAX above 2^24.
- SLAVE_PORT of PORTS or more.
- PEROUT_CTRL with ARM set, when DISARM is also set, when NUM is not zero and
  not below DEN, when PEROUT_PERIOD_NS and NUM are both zero, or when
  PEROUT_NS is 10^9 or more.

A register write takes effect in the cycle in which ``s_axil_bvalid_o``
rises, which is the write's command cycle (Section 4.4). A read waits for a
write that the slave performs in the same cycle, so a read and a write of
one register presented together return the written value. SERVO_OFFSET_LO
and SERVO_DELAY_LO hold the low half of the value as it was when the HI
register was last read, so software reads HI first and LO second and gets
one value. The port configuration should be changed only while the port
carries no PTP traffic.

4.3 Port configuration
----------------------

PORT_CTRLp configures port p. RX_ENABLE enables the receive tap and
TX_ENABLE the transmit path's timestamping. A port with TX_ENABLE clear
passes every frame unchanged and stamps nothing. ETHERNET enables PTP
directly over Ethernet and UDP_IPV4 enables PTP over UDP/IPv4, for both
directions. ONE_STEP enables one-step insertion on the transmit path.

The ingress correction (PORT_RX_CORR) is added to each receive timestamp of
the port and the egress correction (PORT_TX_CORR) to each transmit timestamp.
Each is a signed 24.16 value, so a correction can model the delay between
the reference plane of the port and the cycle in which the core sees the
first beat, in either direction.

4.4 Clock commands
------------------

A write to CLOCK_CMD issues one command to the clock. The command reaches
the clock in the command cycle k, the cycle in which ``s_axil_bvalid_o`` of
the write rises. Servo results reach the clock in a command cycle of their
own (Section 12.9). The commands are listed below with their effect.

=========== ================================================================
Command     Action
=========== ================================================================
0 SET       ToD(k + 4) = (CLOCK_SEC, CLOCK_NS, CLOCK_FRAC). The epoch is
            incremented.
1 STEP      ToD(k + 4) = ToD(k + 3) + inc(k + 3) + step, where the step is
            CLOCK_SEC read as signed 48-bit seconds, plus CLOCK_NS and
            CLOCK_FRAC (Section 7.3). The epoch is incremented.
2 FREQ      The frequency word W becomes FREQ, and inc(k + 4) is the first
            increment that uses it. Refused while SERVO_CTRL.ENABLE is set.
3 SNAPSHOT  SNAP_SEC, SNAP_NS and SNAP_FRAC take ToD(k + 1), and SNAP_SYS
            takes the system time of cycle k + 1. Any read issued after the
            write response returns them.
=========== ================================================================

A SET or STEP is therefore applied in cycle a = k + 3 in the terms of
Section 7.3, and SW_STEPS counts it. A STEP by −1.5 ns, for example, is
written as seconds 0xFFFF_FFFFFFFF, nanoseconds 999,999,998 and fraction
0x80000000. A snapshot is the way to read the ToD and the system time of one
cycle together, and so to learn their offset.

5 Counters
==========

Counters are 32 bits wide, saturate at 0xFFFFFFFF and are cleared by any
write to them, whatever the data and strobes. Events that meet the clear
are kept (Section 13). The counters of each port are
listed below, at 0x400 + 0x40p + 4i.

===== ===================== ===================================================
Index Name                  Counts
===== ===================== ===================================================
0     RX_EVENT              Event messages received and accepted (Section 8)
1     RX_GENERAL            General messages received and accepted
2     RX_IGN_MAC_ERROR      PTP frames ignored for the MAC error flag
3     RX_IGN_SHORT          PTP frames ignored as shorter than their lengths
4     RX_IGN_HEADER         PTP frames ignored for the IPv4 header
5     RX_IGN_VERSION        PTP frames ignored for a versionPTP other than 2
6     RX_IGN_TRANSPORT      PTP frames of a transport not enabled on the port
7     TX_EVENT              Event messages transmitted and stamped
8     TX_ONE_STEP           One-step Sync messages with the time inserted
9     TX_ONE_STEP_ETH       One-step Sync messages over Ethernet, not inserted
10    TX_RESET_DROP         Frames dropped at the transmit input after reset
11    RX_RECORD_DROP        Records of the receive tap dropped (Section 10.3)
12    TX_RECORD_DROP        Records of the transmit path dropped
===== ===================== ===================================================

The core counters are listed below, at 0x600 + 4i.

===== ===================== ===================================================
Index Name                  Counts
===== ===================== ===================================================
0     EXT0_RECORD_DROP      Records of external input 0 dropped
1     EXT1_RECORD_DROP      Records of external input 1 dropped
2     SYNC_REPLACED         Waiting two-step Syncs replaced by a newer Sync
3     FOLLOW_UP_UNMATCHED   Follow_Ups that matched no waiting Sync
4     DELAY_RESP_UNMATCHED  Delay_Resps that matched no waiting Delay_Req
5     DELAY_RESP_NO_SYNC    Matched Delay_Resps without a last sync sample
6     STALE_EPOCH           Syncs and Delay_Reqs stamped in an older epoch
7     SYNC_SAMPLES          Sync samples sent to the servo, near or far
8     DELAY_SAMPLES         Delay samples sent to the servo, near or far
9     SERVO_SAMPLES         Samples taken by the servo
10    SAMPLE_REPLACED       Waiting samples replaced by a newer sample
11    DELAY_OUTLIER         Delay samples rejected as outliers
12    DELAY_NEGATIVE        Negative delay samples rejected in LOCKED
13    FAR_SAMPLES           Far samples taken by the servo
14    SERVO_STEPS           Steps sent by the servo
15    RESULT_STALE          Servo results dropped at the clock (Section 12.9)
16    STEP_OVERRIDDEN       Servo steps dropped for a software SET or STEP
17    SW_STEPS              Software SET and STEP commands applied
18    SAMPLE_STALE          Samples dropped for an epoch change
19    BAD_ORIGIN            Syncs and Follow_Ups with a nanosecondsField of
                            10^9 or more, not used (Section 11.3)
===== ===================== ===================================================

6 Interrupts
============

The bits of IRQ_STATUS are listed below. A bit is set by its event and
stays set until software writes a 1 to it, except RECORD_READY, which is set
again in every cycle in which the record queue is not empty. An event that
meets the write of a 1 to its bit keeps the bit set. ``irq_o`` is
registered and follows IRQ_STATUS and IRQ_MASK one cycle later.

=== ================ =======================================================
Bit Name             Set when
=== ================ =======================================================
0   SERVO_STATE      The servo changes state
1   SERVO_STEP       The servo sends a step
2   SERVO_UNLOCK     The servo returns to UNLOCKED from LOCKING, LOCKED or
                     HOLDOVER (Section 12.4)
3   RECORD_DROP      A record is dropped
4   RECORD_READY     The record queue is not empty
5   PEROUT_FIRED     The periodic output fires
6   PEROUT_DISARMED  A step or write disarms the periodic output
7   EXT_EVENT        An external event is seen on an enabled input
=== ================ =======================================================

7 Clock
=======

7.1 Time of day
---------------

The clock keeps the ToD, the system time and the epoch. The effective
increment of cycle c is

    inc(c) = NOMINAL_INC + F(c)

in units of 2^-32 ns, where F(c) is the frequency word in effect for cycle c
after its clamp (Section 7.2). The sum is saturated to the 8.32 range, which
only a nominal increment within 2^24 units of either end can reach. The ToD
of the next cycle is

    ToD(c + 1) = ToD(c) + inc(c) + step(c)

where step(c) is the step applied in cycle c, or zero. The sum is exact and
is normalized so that the nanoseconds lie in [0, 10^9) and the fraction in
[0, 2^32), and the seconds are taken modulo 2^48. A SET applied in cycle c
replaces the sum, and ToD(c + 1) is the value written. The rollover into the
seconds is decided from each cycle's own sum, so the nanoseconds stay below
10^9 whatever the step.

Software must keep NOMINAL_INC above FREQ_MAX, so the effective increment
stays positive. NOMINAL_INC is 2 + 0x15555555 / 2^32 ns at reset, which is
2.0833333330 ns. A write of NOMINAL_INC or FREQ_MAX with command cycle k
acts from inc(k + 3) on.

7.2 Frequency word
------------------

The frequency word W is written by a FREQ command and by each frequency
update of the servo that the clock applies (Section 12.9). The clock keeps
W as written and clamps it for each increment,

    F(c) = min(max(W, −M), M), with M = min(FREQ_MAX, 2^24)

so a change of FREQ_MAX acts on the stored word. One unit of the word is
2^-32 ns per cycle, 0.11 ppb at 480 MHz, and 2^24 units are 0.19 %. A word
that reaches the clock in cycle k is used from inc(k + 4) on.

7.3 Steps, writes and the epoch
-------------------------------

A step is a signed time held as seconds (48 bits, two's complement),
nanoseconds and a fraction in 2^-32 ns, so its value is
sec + (ns + frac / 2^32) / 10^9 seconds. Software steps the ToD with the
STEP command, and the servo sends steps of the same form. A SET or STEP
applied in cycle a takes effect from cycle a + 1, and the timestamps,
insertions and matches of cycle a use ToD(a) and E(a). A SET or STEP that
reaches the clock in cycle k is applied in cycle a = k + 3.

Every applied SET and STEP, from software or from the servo, increments the
epoch modulo 16, so E(a + 1) = E(a) + 1. A FREQ command and a frequency
update do not change the epoch. Every timestamp inside the core carries the
epoch of its cycle, and the matcher and the servo use it to discard any
sample that spans a step (Sections 11.2 and 12.2). ``ptp_step_o`` is high in
cycle a + 1 for each applied SET or STEP, and SW_STEPS counts those from
software.

7.4 System time
---------------

The system time S advances by the same effective increment as the ToD in
every cycle,

    S(c + 1) = (S(c) + inc(c)) mod 2^80

and is never stepped or written, so it follows the disciplined frequency but
not the phase. ``sys_time_o`` is S(c) bits 79:16 in cycle c. Its integer part
wraps after 2^48 ns (78 hours), as the engine expects. Keeping 32 fraction
bits inside avoids the 2.4 ppm error that a 48.16 counter would make at
2.0833333 ns per cycle.

``ptp_time_o`` is the seconds and nanoseconds of ToD(c) in cycle c.

7.5 PPS
-------

``pps_o`` rises in each cycle c in which the increment of cycle c − 1
carries the ToD into a new second. Without a SET or STEP in cycle c − 1,
that is when ToD(c) has a larger second than ToD(c − 1). When a STEP is
applied in cycle c − 1, the edge is made when ToD(c − 1) + step and
ToD(c) = ToD(c − 1) + step + inc(c − 1) lie in different seconds. In both
cases the edge is made exactly when the nanoseconds and fraction of ToD(c)
are below inc(c − 1). A SET applied in cycle c − 1 makes no edge.

A STEP that crosses a second therefore makes no edge for that second, and a
STEP that leaves the ToD just short of a second lets the increment open it.
For example, with ToD(c − 1) at s seconds and 999,999,999.0 ns and a step of
−1 ns, ToD(c) is s + 1 seconds and 0.083 ns, and ``pps_o`` rises in cycle c.

The pulse stays high for PPS_WIDTH cycles, c to c + PPS_WIDTH − 1. A
PPS_WIDTH of 0 makes no pulse. The reset value, 48,000 cycles, is 100 µs.

7.6 Periodic output
-------------------

The periodic output fires at a target time and then advances the target by
a period of PEROUT_PERIOD_NS + NUM / DEN ns. A write of PEROUT_CTRL with ARM
set, whose command cycle is k, captures PEROUT_SEC, PEROUT_NS, the period and
PEROUT_WIDTH, loads the target with a remainder of zero and sets ARMED from
cycle k + 2. The registers can then be changed without effect until the next ARM, and
reads of them return the values written.

While ARMED, the output fires for each cycle c, from c = k + 3 on, in which
ToD(c) is at or beyond the target. The comparison is exact, with the
target's fraction of a nanosecond being remainder / DEN. A firing raises
``perout_o`` in cycle c for PEROUT_WIDTH cycles, c to c + PEROUT_WIDTH − 1,
sets IRQ_STATUS bit PEROUT_FIRED and advances the target as follows:

1. When NUM is not zero, remainder = remainder + NUM, and if the result is
   DEN or more, DEN is subtracted and one nanosecond is carried. With NUM = 0
   nothing is carried, whatever DEN, and the period is PEROUT_PERIOD_NS.
2. ns = ns + period ns + carry, and sec = sec + period seconds, normalized to
   ns in [0, 10^9), where the period seconds and period ns are
   PEROUT_PERIOD_NS split at multiples of 10^9.

The fraction is kept exactly in the remainder, so a frame period of
1001/30000 s (PERIOD_NS 33,366,666, NUM 2, DEN 3) keeps no drift. The period
may be up to 2^32 − 1 ns, and Section 4.2 lists the values that an ARM
refuses. A firing while ``perout_o`` is high restarts its width, and a
target still in the past after an advance fires again in the next cycle. A
PEROUT_WIDTH of 0 makes no pulse, but the output still fires.

A write with DISARM set, with command cycle k, clears ARMED, and no firing
occurs for ToD(c) with c ≥ k + 2. A SET or STEP, from software or from the
servo, that reaches the clock in cycle k disarms the output the same way,
because the target may then lie far in the past or the future. It sets
PEROUT_DISARMED when ARMED is set in cycle k or an ARM had command cycle
k − 1, so every arm that the SET or STEP ends is reported. A pulse already under way
completes its width. Software re-arms the output. An ARM in the same command
cycle as a SET or STEP wins, and the output then fires only against the
stepped ToD.

7.7 External events
-------------------

Each external event input passes a two-flop synchronizer. An input must stay
high for at least two ``clk_i`` periods and then low for at least two. A
shorter pulse can be missed, and two pulses with a shorter low time between
them can be merged, in both cases without a count. An event of input
n is the first cycle c in which the synchronizer output is high after a cycle
in which it was low. For an input that rises in cycle c_in, synchronous to
``clk_i``, c is c_in + 2. An event on an input whose ENABLE bit in EXT_CTRL
is set makes a record with source EXT, index n and the timestamp of cycle c
with the correction −EXT_CORRn, so the correction is subtracted. The record
enters its source queue in cycle c + 2. The record
carries messageType 0, domainNumber 0, sourcePortIdentity 0 and, as
sequenceId, the count of earlier events of that input since reset modulo
2^16, so the first event carries 0. The event also sets EXT_EVENT. Events of
a disabled input are not counted. An input that is high when reset ends, or
when it is enabled, makes no event until it has been low.

8 Receive taps
==============

8.1 PTP frames
--------------

The tap examines every frame of its port. Let h be 18 when the EtherType at
frame bytes 12 and 13 is 0x8100, and 14 otherwise. Multi-byte fields are
big-endian, and bytes beyond the end of a frame read as zero. The frame is
PTP over Ethernet when the EtherType at bytes h − 2 and h − 1 is 0x88F7,
with the PTP message at m = h. It is PTP over UDP/IPv4 when that EtherType
is 0x0800, the IP version (byte h, bits 7:4) is 4, the IPv4 protocol (byte
h + 9) is 17 and the UDP destination port (bytes h + 22 and h + 23) is 319
or 320, with the PTP message at m = h + 28. These positions assume an IHL
of 5. Every other frame is not PTP and passes without a count, and so does
every frame that starts while RX_ENABLE is clear.

A PTP frame is ignored for the first reason that applies, in the order of
the table below, and counted in that reason's counter. A PTP frame to which
none applies is accepted. It counts in RX_EVENT when its messageType is
below 4 (Sync, Delay_Req, Pdelay_Req, Pdelay_Resp) and in RX_GENERAL
otherwise.

=== ================ =========================================================
Row Counter          Condition
=== ================ =========================================================
1   RX_IGN_MAC_ERROR ``tuser`` is high on the last beat
2   RX_IGN_TRANSPORT The frame's transport (ETHERNET or UDP_IPV4) is not
                     enabled on the port
3   RX_IGN_HEADER    UDP/IPv4 only: IHL is not 5, MF is set, the fragment
                     offset is not zero, or the ones' complement sum of the
                     ten 16-bit words of the IPv4 header is not 0xFFFF
4   RX_IGN_SHORT     The frame ends before a length field says it must, or
                     messageLength is too small (see below)
5   RX_IGN_VERSION   versionPTP (bits 3:0 of byte m + 1) is not 2
=== ================ =========================================================

With F the number of bytes in the frame, TL the IPv4 total length, U the UDP
length and L the PTP messageLength, a frame is short when L is below the
length of its messageType (44 bytes for Sync, Delay_Req and Follow_Up, 54
for Delay_Resp, Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up, and 34
for the others), when F < h + L over Ethernet, or when F < h + TL,
TL < 20 + U or U < 8 + L over UDP/IPv4. The UDP checksum, the MAC and IPv4
addresses, the VLAN ID and the minorVersionPTP are not checked.

RX_ENABLE, ETHERNET, UDP_IPV4 and the ingress correction are taken for a
frame in the cycle of its first beat.

8.2 Fields
----------

The fields of the PTP message that the core uses are listed below, with
their offsets from m (IEEE 1588-2019, Section 13). All of them lie in the
first two beats of the frame.

======================= ========== ============================================
Field                   Bytes      Use
======================= ========== ============================================
messageType             0 [3:0]    Message type
versionPTP              1 [3:0]    Must be 2
messageLength           2 to 3     Length check
domainNumber            4          Records, matcher
twoStepFlag             6 [1]      Matcher, one-step insertion
correctionField         8 to 15    Matcher, signed 2^-16 ns
sourcePortIdentity      20 to 29   Records, matcher (clockIdentity 20 to 27,
                                   portNumber 28 to 29)
sequenceId              30 to 31   Records, matcher
body timestamp          34 to 43   originTimestamp, preciseOriginTimestamp or
                                   receiveTimestamp (seconds 34 to 39,
                                   nanoseconds 40 to 43)
requestingPortIdentity  44 to 53   Delay_Resp, matcher
======================= ========== ============================================

8.3 Timestamps and messages
---------------------------

The receive timestamp of a frame is the timestamp of the cycle of its first
beat with the port's ingress correction (Section 2.3), with the epoch of
that cycle. Each accepted event message sends a record with source RX, the
port number as index, its messageType, domainNumber, sequenceId,
sourcePortIdentity and receive timestamp. Each accepted Sync, Follow_Up and
Delay_Resp of the port in SLAVE_PORT also goes to the matcher with its
fields, its receive timestamp and its epoch. The record, the message and the
counter event of a frame leave the tap in the third cycle after its last
beat, once the MAC error flag is known. Ignored frames send nothing.

9 Transmit paths
================

9.1 Stream and latency
----------------------

The transmit path holds at most three beats, in an output register, a
middle stage and a skid register. ``tx_in_axis_tready_o`` in cycle c is
``tx_out_axis_tready_i`` of cycle c − 1, so the path never deasserts
``tready`` by itself, and the skid register takes the one beat that can
arrive in the cycle after a stall begins. The output register is presented
at the output. In each cycle in which it is empty or its beat is taken, the
middle beat moves into it, and the skid beat, or else the input beat, moves
into the middle stage. In any other cycle an input beat fills the middle
stage when that is empty, and the skid register otherwise.

A beat taken at the input in cycle c is therefore presented at the output
in cycle c + 2 when the MAC holds ``tready`` high, and the path adds a
latency of exactly two cycles. Beats leave in their input order, and a beat
presented at the output stays stable until it is taken. ``tdata``,
``tkeep``, ``tlast`` and ``tuser`` of a beat are passed unchanged except for
the one-step fields of Section 9.3.

9.2 PTP frames
--------------

A frame on the transmit path is examined at the output under the rules of
Section 8.1, with two differences. The IPv4 header checksum is not checked,
and no length is checked. A frame whose last beat carries ``tuser`` is
ignored, and so are the frames that rows 2, 3 and 5 of the table in
Section 8.1 reject. Ignored transmit frames are not counted. TX_ENABLE, ETHERNET,
UDP_IPV4 and ONE_STEP are taken for a frame when its first beat moves into
the output register.

An accepted event message (messageType below 4) counts in TX_EVENT. The
egress time of a frame is the timestamp of the cycle t in which its first
beat is taken at the output (``tvalid`` and ``tready`` high) with the
port's egress correction, and with the epoch E(t).

9.3 One-step Sync
-----------------

A frame is a one-step Sync when its first beat shows a Sync (messageType 0)
with versionPTP 2 and twoStepFlag clear over UDP/IPv4, with IP version 4,
IHL 5, MF clear and a fragment offset of zero, and its port has TX_ENABLE,
UDP_IPV4 and ONE_STEP set. The path then overwrites the fields below and
passes every other byte unchanged. The offsets are frame bytes for h = 14,
and 4 more behind a VLAN tag.

=========================== =========== =====================================
Field                       Frame bytes Value
=========================== =========== =====================================
UDP checksum                40 to 41    0x0000, which RFC 768 allows for IPv4
originTimestamp seconds     76 to 81    Seconds of the egress time (48 bits)
originTimestamp nanoseconds 82 to 85    Nanoseconds of the egress time
=========================== =========== =====================================

The checksum is cleared as the first beat moves into the output register,
so the first beat does not depend on the egress time and stays stable while
it waits for ``tready``. The origin timestamp is the egress time truncated to
whole nanoseconds and is written into the second beat, which holds the
originTimestamp. The correctionField is not changed. An accepted one-step
Sync counts in TX_ONE_STEP and TX_EVENT and sends no record, because its
time is in the frame.

Over Ethernet the originTimestamp lies in the first beat, so the path does
no insertion there. An accepted Sync with twoStepFlag clear over Ethernet
on a port with ONE_STEP set passes unchanged, is counted in TX_ONE_STEP_ETH
and sends a record with its egress time. Software uses two-step Sync on such
ports.

9.4 Records and Delay_Req
-------------------------

Every accepted event message other than a one-step Sync over UDP/IPv4 sends
a record with source TX, the port number as index, its messageType,
domainNumber, sequenceId, sourcePortIdentity and egress time. An accepted
Delay_Req of the port in SLAVE_PORT also goes to the matcher with its
sequenceId, domainNumber, egress time and epoch. The record, the message and
the counter events of a frame leave the path in the third cycle after its
last beat has been taken.

10 Records
==========

10.1 Format
-----------

A record holds its source (0 RX, 1 TX, 2 EXT), its index (port or input
number), messageType, domainNumber, sequenceId, sourcePortIdentity and
timestamp. Each source keeps up to four records in its own queue, and an
arbiter moves one record per cycle, round-robin over the sources, into the
record queue of 256 records. The sources are ordered receive taps 0 to
P − 1, transmit paths 0 to P − 1, then external inputs 0 and 1.

10.2 Readout
------------

Software reads the record at the head of the queue as eight words. A read
of RECORD_WORD0 removes the head record into a latch and returns its word 0.
When the queue is empty, the latch is cleared and the read returns 0, with
VALID clear. Reads of words 1 to 7 return the latch and do not change the
queue. The words are listed below.

====== ========== =========================================================
Word   Bits       Content
====== ========== =========================================================
0      [31]       VALID, a record was latched
0      [21:20]    SOURCE
0      [18:16]    INDEX
0      [15:8]     domainNumber
0      [3:0]      messageType
1      [31:16]    sourcePortIdentity portNumber
1      [15:0]     sequenceId
2      [31:0]     sourcePortIdentity clockIdentity bits 63:32
3      [31:0]     sourcePortIdentity clockIdentity bits 31:0
4      [15:0]     Timestamp seconds bits 47:32
5      [31:0]     Timestamp seconds bits 31:0
6      [29:0]     Timestamp nanoseconds
7      [15:0]     Timestamp fraction in 2^-16 ns
====== ========== =========================================================

RECORD_STATUS.COUNT is the number of records in the record queue, 0 to
256, not counting those still in the source queues.

10.3 Order and drops
--------------------

The records of one source enter the record queue in the order of their
frames or events. The order between sources is free, since each record
carries its own time. A record that finds its source queue full is dropped,
counted in the drop counter of its source (RX_RECORD_DROP or TX_RECORD_DROP
of its port, EXT0_RECORD_DROP or EXT1_RECORD_DROP) and sets RECORD_DROP.
Every source presenting a record in the same cycle loses nothing, as long
as its own queue has room. A source queue fills only while the record queue
is full or while the sources together present more than one record per
cycle for several cycles.

11 Matcher
==========

11.1 Configuration and acceptance
---------------------------------

The matcher pairs the slave port's messages into samples for the servo. It
is configured by SLAVE_PORT, DOMAIN, the parent port identity (PARENT_ID and
PARENT_PORT, the master that the best master clock algorithm chose) and the
port's own identity (OWN_ID and OWN_PORT). Any write to one of these
registers clears the matcher and the delay filter (Section 12.8). A write
with command cycle k applies to the messages that leave the ports in cycle k
or later, and its clear comes before them.

The clear reaches the matcher in cycle m = k + 1 and also discards every
pair still in its pipeline. A message that reached the matcher in cycles
m − 9 to m − 1 gives no sample and is not counted in SYNC_SAMPLES or
DELAY_SAMPLES, and a Delay_Resp that reached it in cycles m − 6 to m − 1 is
not counted in DELAY_RESP_NO_SYNC. No sample leaves the matcher in cycles m
to m + 8, so no sample of the old parent reaches the servo after the clear.
The other counts of those messages are kept.

A message reaches the matcher in the cycle after it leaves its port, so in
each cycle the matcher takes at most one receive message of the slave port
(Sync, Follow_Up or Delay_Resp) and at most one transmitted Delay_Req of the
slave port. The matcher handles completed pairs strictly in order, so each
one sees the waiting messages and the last sync sample as every earlier one
left them. A receive message is considered only when its domainNumber
equals DOMAIN and its sourcePortIdentity equals the parent port identity.
Other messages are foreign, and they are ignored without a count. A
Delay_Req is considered when its domainNumber equals DOMAIN, and its source
port is not checked.

11.2 Epoch
----------

The matcher uses the epoch E(c) of the cycle c in which a message reaches
it. In a cycle in which the epoch differs from that of the previous cycle,
the matcher first clears its waiting Sync, its last sync sample and its
waiting Delay_Req, and then judges any message of that cycle. A considered
Sync or Delay_Req whose local timestamp carries an epoch other than E(c) is
dropped and counted in STALE_EPOCH, so no sample spans a step. When both
occur in one cycle, STALE_EPOCH counts both in that cycle. Follow_Up and
Delay_Resp carry no local time and are not checked against the epoch.

11.3 Sync and Follow_Up
-----------------------

A considered Sync of the current epoch replaces any waiting Sync, which is
counted in SYNC_REPLACED. With twoStepFlag clear it completes at once, with
t1 its originTimestamp and c its correctionField. With twoStepFlag set it is
held as the waiting Sync with its receive timestamp t2, correction c1,
sequenceId and epoch. A considered Follow_Up whose sequenceId equals that of
the waiting Sync completes it with t1 its preciseOriginTimestamp and
c = c1 + its correctionField, modulo 2^64, and the waiting Sync is cleared.
Any other Follow_Up is dropped and counted in FOLLOW_UP_UNMATCHED.

A Sync that would complete with a nanosecondsField of t1 of 10^9 or more
gives no sample and counts in BAD_ORIGIN. The one-step Sync still replaces
the waiting Sync, the Follow_Up still clears it, and the last sync sample is
kept. Every other completed Sync gives the sync sample ms = diff(t2, t1, c)
of Section 11.5. A near ms is kept as the last sync sample, replacing the
previous one, and a far ms clears the last sync sample. In both cases a sync
sample with the epoch of the Sync's timestamp goes to the servo and counts
in SYNC_SAMPLES.

11.4 Delay_Req and Delay_Resp
-----------------------------

A considered Delay_Req of the current epoch is held as the waiting
Delay_Req, with its egress time t3, sequenceId and epoch, and replaces any
waiting one without a count. A considered Delay_Resp matches when a
Delay_Req is waiting, the sequenceIds are equal and its
requestingPortIdentity equals the own port identity. Any other Delay_Resp is
dropped and counted in DELAY_RESP_UNMATCHED. A matched Delay_Resp clears the
waiting Delay_Req. When no last sync sample exists, it is then dropped and
counted in DELAY_RESP_NO_SYNC.

Otherwise the matcher forms sm = t4 − t3 − c4, with t4 the receiveTimestamp
and c4 the correctionField of the Delay_Resp, as follows:

1. ds = (sec(t4) − sec(t3)) mod 2^48 read as signed, and
   dn = ns(t4) − ns(t3) with both fields unsigned.
2. If ds < −2 or ds > 2, sm is far.
3. Otherwise sm = ((ds × 10^9 + dn) × 2^16) − frac(t3) − c4 modulo 2^64,
   read as signed. sm is far when it is 2^47 or more or below −2^47.

A near sm gives the delay sample (ms_last + sm) >>> 1, with the sum formed
in 65 bits, and a far sm a delay sample marked far. Either goes to the servo
with the epoch of the Delay_Req and counts in DELAY_SAMPLES. The
nanosecondsField of t4 is not checked.

11.5 Difference of two PTP times
--------------------------------

diff(a, b, x) forms a − b − x for a local timestamp a (seconds, nanoseconds,
16-bit fraction), a PTP time b from a message body (seconds, 32-bit
nanosecondsField) and a correction x in 48.16. No multiply or divide is
used.

1. ds = (sec(a) − sec(b)) mod 2^48 read as signed 48-bit, and
   dn = ns(a) − ns(b) with both fields unsigned.
2. The far value is (fs, fn) = (ds − 1, dn + 10^9) when dn < 0, and (ds, dn)
   otherwise, fs in 48-bit two's complement.
3. If ds < −2 or ds > 2, the result is far with (fs, fn).
4. Otherwise v = ((ds × 10^9 + dn) × 2^16) + frac(a) − x modulo 2^64, read
   as signed. The term ds × 10^9 is one of the constants 0, ±10^9 and
   ±2 × 10^9. If v ≥ 2^47 or v < −2^47 (beyond ±2^31 ns), the result is far
   with (fs, fn). Otherwise it is near with the value v.

A sample sent to the servo holds its kind (sync or delay), the far flag, the
near value, fs, fn and its epoch. The fields that do not apply are zero: the
value of a far sample, and fs and fn of a near sample and of every delay
sample. A sample leaves the matcher in the ninth cycle after the message
that completes it reaches the matcher.

12 Servo
========

12.1 Notation
-------------

Values are two's complement unless stated otherwise, and ">>>" is an
arithmetic shift right, which rounds toward minus infinity. Thresholds are
unsigned whole ns, and a value x is beyond a threshold T when
\|x\| > T × 2^16. sat(x, m) clamps x to [−m, m], and M = min(FREQ_MAX, 2^24).
Intermediate products and sums are exact.

The servo state is listed below.

=============== ====== =====================================================
Name            Bits   Meaning
=============== ====== =====================================================
state           3      DISABLED, UNLOCKED, LOCKING, LOCKED or HOLDOVER
filter          64     Delay filter in 48.16, never negative
loaded          1      The filter holds a value
reject_run      3      Outliers rejected in a row
i               32     Integral term, \|i\| ≤ M of the cycle i was last written
f               32     Frequency word of the last PI update or HOLDOVER entry
lock_run        8      Offsets within the lock threshold in a row, at most 255
beyond_run      3      Offsets beyond the step threshold in a row
last_sync_time  64     ``sys_time_o`` when the last sync sample was taken
=============== ====== =====================================================

12.2 Sample input
-----------------

The servo holds one waiting sample, from the cycle after the sample leaves
the matcher. A sample that arrives while one waits and is not taken in that
cycle replaces it, counted in SAMPLE_REPLACED. The servo takes the waiting
sample in the first cycle t in which it is idle, at least 64 cycles have
passed since it took the previous one, its state is not DISABLED and no
clear, enable or disable is waiting to be applied (Section 12.8). It counts
the sample in SERVO_SAMPLES. A sample stays in processing for 11 cycles
after its take, and the servo is idle otherwise. In a cycle in which the
epoch changes, the waiting sample is dropped and counted in SAMPLE_STALE. A
sample whose epoch differs from E(t) is dropped at the take. It is counted in
SAMPLE_STALE alone, not in SERVO_SAMPLES, and starts no 64-cycle spacing.
The servo discards, without a count, a sample that arrives in a cycle in
which ENABLE is clear (Section 12.8).

A sample taken in cycle t is processed with the values that SERVO_KP,
SERVO_KI, GAIN_SHIFT, FILTER_SHIFT, STEP_THRESHOLD, LOCK_THRESHOLD,
UNLOCK_THRESHOLD, OUTLIER_THRESHOLD, LOCK_COUNT, STEP_IN_LOCK, INITIAL_DELAY
and FREQ_MAX hold in cycle t, which are those written with a command cycle
of t or earlier. A write with a later command cycle acts from the next
sample on. HOLDOVER_TIMEOUT is read by each holdover check (Section 12.7),
and the clamp of i at an enable uses FREQ_MAX of the cycle before the
enable is applied.

12.3 Delay samples
------------------

A delay sample is processed as follows.

1. A far sample counts in FAR_SAMPLES and is ignored.
2. d = the sample value. When d < 0, the sample is rejected and counted in
   DELAY_NEGATIVE in LOCKED, and d = 0 in the other states.
3. If loaded is clear, filter = d, loaded = 1 and reject_run = 0.
4. Otherwise, if d − filter > OUTLIER_THRESHOLD × 2^16, the sample is
   rejected, counted in DELAY_OUTLIER, and reject_run = reject_run + 1. When
   reject_run reaches 8, loaded = 0 and reject_run = 0, so the filter reloads
   from the next sample.
5. Otherwise filter = filter + ((d − filter) >>> F) and reject_run = 0.

Negative samples are clamped outside LOCKED because, while the frequency is
still wrong, the drift between a Sync and the next Delay_Req makes honest
samples negative (about −0.5 µs at +100 ppm with a 1 µs path and a
Delay_Req 30 ms after its Sync).

12.4 Sync samples and states
----------------------------

A sync sample sets last_sync_time to ``sys_time_o`` of the cycle in which it
is taken. In HOLDOVER the state first becomes LOCKING. The sample is then
processed by the rules below, in order, and each change of state sets
SERVO_STATE.

1. Far sample. It counts in FAR_SAMPLES. In LOCKING or LOCKED the state
   becomes UNLOCKED and SERVO_UNLOCK is set. The servo steps by −(fs, fn)
   (Section 12.6), lock_run = 0 and beyond_run = 0, there is no PI update,
   and the rules below do not apply.
2. Offset. D = filter when loaded is set, and INITIAL_DELAY × 2^16
   otherwise. offset = ms − D in 64 bits. SERVO_OFFSET and SERVO_DELAY show
   offset and D.
3. Return to UNLOCKED. In LOCKING or LOCKED, an offset beyond
   STEP_THRESHOLD increments beyond_run. An offset within STEP_THRESHOLD
   clears beyond_run in every state.
   When beyond_run reaches 8, the state becomes UNLOCKED, SERVO_UNLOCK is
   set and beyond_run = lock_run = 0, and rule 4 follows with the same
   offset.
4. UNLOCKED.

   a. An offset beyond STEP_THRESHOLD is stepped out, a step by −offset.
   b. Otherwise, when loaded is set, the state becomes LOCKING and
      lock_run = 0. An offset beyond LOCK_THRESHOLD is stepped out.
      Otherwise the PI update (Section 12.5) and rule 6 follow with the same
      offset.
   c. Otherwise the PI update follows and the state stays UNLOCKED.

5. LOCKING or LOCKED, when rule 3 did not change the state. With
   STEP_IN_LOCK set, an offset beyond STEP_THRESHOLD is stepped out and
   lock_run = 0. Otherwise the PI update and rule 6 follow.
6. Lock accounting after a PI update. In LOCKING, lock_run = 0 for an offset
   beyond LOCK_THRESHOLD and min(lock_run + 1, 255) otherwise, and the state
   becomes LOCKED when lock_run ≥ LOCK_COUNT. In LOCKED, an offset beyond
   UNLOCK_THRESHOLD returns the state to LOCKING with lock_run = 0.

The PI thus runs from the first sync sample after a step with the initial
delay, and corrects the frequency before the filter loads. The first offset
formed with the filter is stepped out when it exceeds the lock threshold, so
the phase error that the initial delay left, about one path delay, is not
slewed at the clamped rate. A new parent seconds away gives far samples,
which return the servo to UNLOCKED and step to it, so it is never left
unresolved.

12.5 PI update
--------------

With kp = SERVO_KP, ki = SERVO_KI (unsigned 16-bit) and S = GAIN_SHIFT,

    p = (kp × offset) >>> S,   q = (ki × offset) >>> S
    i = sat(i − q, M),         f = sat(i − p, M)

where the second line uses the new i. The servo sends f to the clock as a
frequency update with the epoch of the sample. A positive offset (local
time ahead of the parent) thus lowers the frequency word.

12.6 Steps
----------

A step by −offset is formed from v = −offset (64 bits, no overflow since
\|offset\| < 2^49) as follows. n = v >>> 16 is the whole ns and v mod 2^16
the fraction. The seconds are sec = ⌊n / 10^9⌋, between −3 and 6, so that
ns = n − sec × 10^9 lies in [0, 10^9). The step sent is seconds sec (48-bit
two's complement), nanoseconds ns and fraction (v mod 2^16) × 2^16, with the
epoch of the sample.

A step by −(fs, fn) is (−fs, 0) when fn = 0, and (−fs − 1, 10^9 − fn)
otherwise, with fraction 0.

Each step sent counts in SERVO_STEPS and sets SERVO_STEP, whether the clock
applies it or not. After a step, i is kept and no frequency update is sent
for that sample.

12.7 Holdover
-------------

The servo checks the holdover timeout in every cycle h in which it is idle,
after the clear, enable or disable applied in h and before the take of h.
The check uses ``sys_time_o`` of cycle h − 3, written S(h − 3), and the
HOLDOVER_TIMEOUT written with a command cycle before h. In LOCKING
or LOCKED, when

    (S(h − 3) − last_sync_time) mod 2^64 ≥ HOLDOVER_TIMEOUT × 2^26

the state is HOLDOVER from cycle h + 1, and the servo sends a frequency
update with f = i, which reaches the clock in cycle h + 1 with the epoch
E(h + 1). The comparison is modular, so it holds across the wrap of the
system time.

When S(c) is the first system time that meets the timeout, the check of
cycle c + 3 is the first that can fire. A sync sample taken in cycle c, c + 1
or c + 2 is still in processing in cycle c + 3, so that check is not made.
The sample is processed in the state it found and sets last_sync_time, and
no HOLDOVER follows. A sample taken in cycle c + 3 finds the servo entering
HOLDOVER, so f = i is sent and the sample is then processed from LOCKING.
A clear or disable applied in cycle c + 3 or earlier leaves a
state in which the check does not fire.

The clock drops the update when a SET or STEP reached it before the update
and is applied after it (Section 12.9). To restore W = i, in every cycle h
in which the servo is HOLDOVER and idle and E(h) differs from E(h − 1), the
servo sends f = i again, and it reaches the clock in cycle h + 1 with the
epoch E(h + 1). After the last SET or STEP of a run the clock therefore
holds W = i. In HOLDOVER nothing else changes the frequency word until the
next sync sample, which the servo processes from LOCKING (Section 12.4).

12.8 Clear, enable and disable
------------------------------

A write to SLAVE_PORT, DOMAIN, PARENT_ID_HI, PARENT_ID_LO, PARENT_PORT,
OWN_ID_HI, OWN_ID_LO or OWN_PORT clears the matcher (waiting Sync, last sync
sample and waiting Delay_Req), clears the filter (loaded = 0,
reject_run = 0), drops the waiting sample without a count and sets
lock_run = beyond_run = 0. Unless the servo is DISABLED, its state becomes
UNLOCKED. The integral term i is kept. The clear reaches the servo in the
cycle after the command cycle of the write.

Clearing SERVO_CTRL.ENABLE sets the state DISABLED. Setting ENABLE, a
change from 0 to 1, sets the state UNLOCKED, clears the filter, loads i with
the clock's frequency word W of that cycle (Section 7.2) clamped to
[−M, M], and sets lock_run = beyond_run = 0. A write of ENABLE = 1 while
ENABLE is set, such as one that changes STEP_IN_LOCK, leaves the state, the
filter and i unchanged.

ENABLE takes its new value in the command cycle k of the write, and the
servo applies an enable or disable in that cycle when it is idle, so the new
state holds from cycle k + 1. No sample is taken in cycle k. After an enable,
a sample that arrives in cycle k or later is kept and can be taken from
cycle k + 1, and one that arrived before k has been discarded. A disable
discards the waiting sample in cycle k and every sample that arrives from
cycle k on.

A clear, enable or disable that arrives while a sample is in processing
waits until the processing ends, and the sample finishes normally, with its
state, filter, i and f. Its results are withheld when ENABLE is clear in
any cycle of the processing before they are due, even if ENABLE is set
again in time. For a sample taken in cycle t, the step is withheld when
ENABLE is clear in any cycle from t + 1 to t + 4, and the frequency update
when it is clear in any cycle from t + 1 to t + 10. A withheld step is not
counted in SERVO_STEPS and does not set SERVO_STEP. The counts and status
bits of the processing itself (FAR_SAMPLES, DELAY_OUTLIER, DELAY_NEGATIVE,
SERVO_STATE and SERVO_UNLOCK) are raised as for any other sample. A result that reaches the clock in a cycle in which ENABLE is
clear is dropped there (Section 12.9).

12.9 Results at the clock
-------------------------

Each servo step and frequency update carries the epoch of its sample. A
result that reaches the clock in cycle k is judged against the epoch as it
stands after every SET and STEP that reached the clock before cycle k, which
is E(k + 3). It is applied only when its epoch equals that value and
SERVO_CTRL.ENABLE is set. Otherwise it is dropped and counted in
RESULT_STALE. A servo result in flight therefore never lands after a
software SET or STEP, or after the servo has been disabled. An applied servo
step is applied in cycle k + 3 and increments the epoch like a software
step, and an applied frequency update is used from inc(k + 4) on. For a
sample taken in cycle t, a step reaches the clock in cycle t + 5 and a
frequency update in cycle t + 11.

12.10 Default gains
-------------------

The reset values of the gains suit a Sync interval of 1/16 s, N = 30,000,000
cycles at 480 MHz. A frequency word that corrects an offset of x ns within
one interval is x × 2^32 / N, so a gain g of a full correction per interval
needs kp = g × 2^(16 + S) / N, which is g × 36,650.4 at S = 24. The reset
values kp = 25,655 and ki = 10,995 are these products for g = 0.7 and 0.3,
rounded to the nearest integer. The filter shift F = 2 moves the delay
filter a quarter of the way to each accepted sample, and LOCK_COUNT = 16
asks for one second of offsets within the lock threshold at this interval.

For another interval of N' cycles, kp and ki scale with N / N' at the same
S, or S is lowered by log2(N / N') for the same kp and ki. For a Sync every
2,048 cycles, S = 10 with kp = 22,938 and ki = 9,830 keeps the same loop
gains.

13 Concurrent requests
======================

The table below gives the outcome wherever two requests meet on one state
or resource, or states that their order is free.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - A software SET or STEP and a servo step that reach the clock in the
       same cycle
     - The software command is applied. The servo step is dropped and
       counted in STEP_OVERRIDDEN, or in RESULT_STALE when its epoch was
       already old.
   * - A software SET or STEP and a servo frequency update that reach the
       clock in the same cycle
     - Both are applied, because the update's epoch is still current in that
       cycle. Later results of that epoch are dropped.
   * - A software FREQ and a servo frequency update that reach the clock in
       the same cycle
     - FREQ is accepted only while SERVO_CTRL.ENABLE is clear, so the
       software word is applied, and the servo update is dropped and counted
       in RESULT_STALE.
   * - A step or write and a timestamp in the same cycle
     - The timestamp uses the ToD and the epoch before the step. From the next
       cycle on, timestamps carry the new ToD and epoch.
   * - A SET or STEP and a PPS carry in the same cycle
     - A SET makes no edge. After a STEP the edge is made when the increment
       alone carries ToD + step into a new second (Section 7.5).
   * - A Delay_Resp and a Delay_Req of the slave port in the same cycle
     - The Delay_Resp is matched against the waiting Delay_Req first, and the
       new Delay_Req then replaces it.
   * - An epoch change and a Sync or Delay_Req in the same cycle
     - The matcher clears first and then judges the message against the new
       epoch.
   * - A stale Sync and a stale Delay_Req at the matcher in the same cycle
     - Both are counted in STALE_EPOCH.
   * - A write that clears the matcher and messages leaving the ports in its
       command cycle
     - The clear acts first, and those messages are judged against the new
       configuration.
   * - A write that clears the matcher and pairs in the matcher's pipeline
     - The pairs are discarded, and no sample of them reaches the servo
       (Section 11.1).
   * - A new sample while one waits in the servo
     - The newer one replaces the waiting one, counted in SAMPLE_REPLACED,
       unless the waiting one is taken in that cycle.
   * - A clear, enable or disable while a sample is in processing
     - Applied when the processing ends. The sample finishes with the state
       before it. After a disable its results are withheld (Section 12.8).
   * - A write of the servo configuration while a sample is in processing
     - The sample keeps the values of its take cycle, and the write acts from
       the next sample (Section 12.2).
   * - A write of ENABLE = 1 while ENABLE is set
     - No effect on the state, the filter or i.
   * - The holdover timeout, first met by S(c), and the take of a sync sample
       in cycle c to c + 3
     - A sample taken in c to c + 2 is processed in the state it found, and
       no HOLDOVER follows. A sample taken in c + 3 finds the servo entering
       HOLDOVER, so f = i is sent and the sample is then processed from
       LOCKING.
   * - A SET or STEP and the holdover update in flight
     - The clock drops the update when the SET or STEP reached it first. The
       epoch change makes the servo send f = i again (Section 12.7).
   * - Records of several sources in the same cycle
     - All enter their source queues. Their order in the record queue is
       free, and the order of each source is kept.
   * - A read of RECORD_WORD0 and a record entering an empty queue in the
       same cycle
     - Either outcome is allowed. The read returns the record or VALID clear.
   * - The periodic output and a SET or STEP
     - The output is disarmed before the new ToD takes effect (Section 7.6)
       and PEROUT_DISARMED is set, also for an ARM of the previous command
       cycle that has not yet set ARMED. A pulse already under way completes
       its width. An ARM in the same command cycle as the SET or STEP wins.
   * - ARM and DISARM in one write of PEROUT_CTRL
     - Refused with SLVERR.
   * - A write to a counter and an event of it
     - A write with command cycle k clears the events that a read with
       R = k or earlier includes (R as in the next row). Every event that a
       read includes from R = k + 1 on is counted after the clear, so an
       event at R = k + 1 leaves the counter at 1, and a stale Sync and a
       stale Delay_Req of one cycle leave it at 2.
   * - A read of a counter and an event of it
     - The read returns the count of cycle R − 1, where R is the cycle in
       which ``s_axil_rvalid_o`` of the read rises. A read includes the
       events below when R is at least the cycle given, and an earlier read
       never includes them:

       - b + 6: RX_EVENT, RX_GENERAL, the five RX_IGN counters and
         RX_RECORD_DROP of a frame whose last beat is taken on the receive
         tap in cycle b.
       - t + 6: TX_EVENT, TX_ONE_STEP, TX_ONE_STEP_ETH and TX_RECORD_DROP of
         a frame whose last beat is taken at the transmit output in cycle t.
         While the MAC holds ``tready`` high, t = c + 2 for a last beat taken
         at the transmit input in cycle c (Section 9.1).
       - c + 4: TX_RESET_DROP of a frame whose last beat is taken at the
         transmit input in cycle c.
       - a + 5: SYNC_REPLACED, FOLLOW_UP_UNMATCHED, DELAY_RESP_UNMATCHED,
         STALE_EPOCH and BAD_ORIGIN of a message that reaches the matcher in
         cycle a. A receive message of the slave port reaches it in
         a = b + 4, and its Delay_Req in a = t + 4 (Sections 8.3, 9.4 and
         11.1).
       - a + 10: DELAY_RESP_NO_SYNC of a Delay_Resp that reaches the
         matcher in cycle a.
       - a + 12: SYNC_SAMPLES or DELAY_SAMPLES of a sample that leaves the
         matcher in cycle a + 9, completed by a message that reaches it in
         cycle a (Section 11.5).
       - s + 4: SERVO_SAMPLES, SAMPLE_REPLACED or SAMPLE_STALE of a sample
         taken, arriving or dropped in cycle s.
       - s + 8: FAR_SAMPLES, DELAY_OUTLIER, DELAY_NEGATIVE or SERVO_STEPS of
         a sample taken in cycle s.
       - k + 3: SW_STEPS of a SET or STEP with command cycle k.
       - k + 4: RESULT_STALE or STEP_OVERRIDDEN of a result that reaches the
         clock in cycle k.
       - e + 3: EXT0_RECORD_DROP or EXT1_RECORD_DROP of a record dropped at
         its source queue in cycle e.
   * - A read of SERVO_STATUS, SERVO_OFFSET, SERVO_DELAY, SERVO_FREQ or
       SERVO_INTEGRAL and a change of the servo's values
     - The read returns the servo's values of cycle R − 1, with R as in
       the row above. A read shows each change below when R is at least the
       cycle given, and the value from before the change when R is earlier:

       - s + 6: STATE and FILTER_LOADED in SERVO_STATUS, SERVO_OFFSET_HI and
         SERVO_DELAY_HI of a sample taken in cycle s.
       - s + 11: SERVO_INTEGRAL of a sample taken in cycle s.
       - s + 12: SERVO_FREQ of a sample taken in cycle s.
       - k + 2: the changes of an enable or disable with command cycle k
         that the servo applies in cycle k (Section 12.8).
       - k + 3: the changes of a clear by a write with command cycle k that
         the servo applies in cycle k + 1.
       - s + 14: the changes of a clear, enable or disable that waits for
         the processing of a sample taken in cycle s, which the servo
         applies in cycle s + 12.
       - h + 2: HOLDOVER in STATE, and f = i in SERVO_FREQ, after the check
         of cycle h that enters HOLDOVER (Section 12.7).

       A sample changes only the values that Sections 12.3 to 12.5 give for
       it, so a step leaves SERVO_INTEGRAL and SERVO_FREQ as they were. When
       the check of cycle h enters HOLDOVER and a sample is taken in the same
       cycle, reads with R = h + 2 to h + 5 show HOLDOVER and later ones the
       state of the sample. SERVO_OFFSET_LO and SERVO_DELAY_LO return the
       low half of the value that the last read of their HI register showed
       (Section 4.2), so a read of HI with R ≥ s + 6 followed by a read of
       LO gives the whole value of the sample.
   * - An event that sets an IRQ_STATUS bit and a write of 1 that clears it,
       in the same cycle
     - The bit stays set.
   * - An AXI4-Lite read and write presented in the same cycle
     - The write is served first, so a read of the same register returns
       the written value.
   * - An AXI4-Lite access in the first cycle after reset
     - Accepted and answered with reset values.
   * - A frame in progress on a receive tap when reset ends
     - Ignored to its last beat, without a count.
   * - A frame in progress at a transmit input when reset ends
     - Dropped to its last beat and counted once in TX_RESET_DROP. The abort
       beat leaves first.

14 Targets
==========

The core is designed to meet the targets below at 480 MHz.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Quantity
     - Target
   * - Ports
     - Every receive tap and transmit path carries one 512-bit beat per cycle
       at 480 MHz, frames of 64 bytes and up back to back. The transmit
       path's latency is exactly two cycles and it never deasserts
       ``tready`` by itself.
   * - Timestamps and insertion
     - Equal to the model in every record and every one-step Sync, cycle
       exact.
   * - Records
     - One per cycle into the record queue. An event message on every
       receive and transmit port in the same cycle loses nothing.
   * - Servo arithmetic
     - Offset, delay filter, frequency word and state equal to the model
       sample for sample.
   * - Lock, servo alone
     - With the model's clock as the plant at a Sync interval of 1/16 s and
       one cycle of timestamp quantization, from ±100 ppm and a 1 ms offset:
       at most two steps, LOCKED within 64 samples, then \|offset\| ≤ 10 ns
       over 1,000 samples, with the default gains.
   * - Lock, whole core
     - With the testbench as grandmaster with exact time, a 1 µs path with
       ±2 ns variation and a Sync every 2,048 cycles with gains scaled for
       that interval: the same lock within 64 samples, and
       \|ToD − master time\| ≤ 10 ns at every sample over 256 samples.
   * - Holdover
     - The frequency word stays at the integral term, bit exact, for the
       whole holdover.
   * - Time outputs
     - The system time advances by the effective increment in every cycle,
       modulo 2^64 at ``sys_time_o``, which is its truncation. The ToD's ns
       field stays below 10^9 through every step and write.
   * - Clock
     - 480 MHz on ASAP7, laid out as one block at its default size if below
       40,000 cells, else at a reduced port count.

15 Limitations
==============

- One-step insertion is done over UDP/IPv4 only, and it zeroes the UDP
  checksum. IPv6 is not recognized.
- The inserted originTimestamp is truncated to whole ns, and the fraction is
  not added to the correctionField, so one-step Sync carries up to 1 ns of
  truncation.
- A frame with more than one VLAN tag, or with IPv4 options, is not PTP or
  is ignored.
- The transmit path inserts the time before it knows the length, the IPv4
  header checksum or the error flag of a frame. A one-step Sync that ends
  with ``tuser`` set is still rewritten but is neither counted nor recorded.
- Records are lost when the sources together present more than one record
  per cycle for long enough to fill a source queue of four, or when
  software leaves the record queue full. Every lost record is counted.
- The epoch has 4 bits. A timestamp that is 16 steps old when it reaches
  the matcher looks current. Far more steps than that cannot occur while a
  frame crosses a port.
- The matcher serves one slave port, the delay request-response mechanism
  and one parent. Pdelay messages are recorded but not matched, and the core
  does not act as a transparent clock.
- The servo takes at most one sample per 64 cycles, far below any Sync
  rate.
- The system time is never stepped, so it drifts in phase from the ToD
  after a step. Software learns their offset from a snapshot.
- The periodic output must be re-armed by software after every step or
  write of the ToD.
- The ToD seconds wrap modulo 2^48.
