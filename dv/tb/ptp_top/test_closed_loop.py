# =============================================================================
# test_closed_loop.py : whole-core servo lock against an exact grandmaster
# =============================================================================

import logging
import os
import random
import sys
from dataclasses import dataclass
from fractions import Fraction
from pathlib import Path

import cocotb
from scapy.contrib.ptp_v2 import PTP
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
MODEL = ROOT / "dv" / "model"
for path in (str(HERE), str(MODEL)):
    if path not in sys.path:
        sys.path.insert(0, path)

from ptp_env import MISC_STEP, STREAM_TX_OUT_READY, PtpEnv  # noqa: E402
from sps_ptp_model import match as m  # noqa: E402
from sps_ptp_model import regs as r  # noqa: E402
from sps_ptp_model import servo as s  # noqa: E402
from sps_ptp_model.plant import NOMINAL_INC, Grandmaster, Plant  # noqa: E402

STEP_IN_LOCK = 1 << 1

# =============================================================================
# Loop constants
# =============================================================================

LOG = logging.getLogger("cocotb.ptp_closed_loop")
LOG.setLevel(logging.INFO)

SLAVE = 1
PARENT_ID, PARENT_NUMBER = 0x0011_22FF_FE33_4455, 1
OTHER_ID, OTHER_NUMBER = 0x0066_77FF_FE88_99AA, 3
OWN_ID, OWN_NUMBER = 0x00AA_BBFF_FECC_DDEE, 2

SECOND = 1_000_000_000
NS = 1 << 16
CYCLE_NS = Fraction(SECOND, 480_000_000)
INTERVAL_CYCLES = 2_048
MASTER_START = 1_700_000_000 * SECOND + 123_456_789

# Sync every 2,048 cycles: the loop gains of the reset values, with S lowered to 10
KP_2048 = 22_938
KI_2048 = 9_830
SHIFT_2048 = s.FILTER_SHIFT_RESET << 8 | 10

FOLLOW_UP_AFTER = 64
DELAY_REQ_AFTER = 256
TURNAROUND_NS = 200
RESPONSE_LIMIT = 1_200
STATUS_AFTER = 120

LOCK_SAMPLES = 64
RELOCK_SAMPLES = 8
HOLD_SAMPLES = 256
ERROR_LIMIT = 10

PTP_MAC = "01:00:5e:00:01:81"
PTP_IP = "224.0.1.129"


# =============================================================================
# Frames
# =============================================================================

def wire_frame(message, event, mac, address, tail=b""):
    port = 319 if event else 320
    return bytes(Ether(dst=PTP_MAC, src=mac) / IP(src=address, dst=PTP_IP, ttl=1)
                 / UDP(sport=port, dport=port) / message / Raw(tail))


def master_frame(message):
    """Frame of a model PtpMessage sent by a grandmaster."""
    clock_identity, port_number = message.source_port >> 16, message.source_port & 0xFFFF
    header = dict(domainNumber=message.domain, correctionField=m.wrap(message.correction, 64),
                  clockIdentity=clock_identity, portNumber=port_number, sequenceId=message.seq_id)
    if message.msg_type == m.MSG_SYNC:
        ptp = PTP(messageType=0, flags=0x0200 if message.two_step else 0, controlField=0,
                  originTimestamp_seconds=message.body_sec,
                  originTimestamp_nanoseconds=message.body_ns, **header)
        return wire_frame(ptp, True, "02:00:00:00:00:0a", "10.0.0.10")
    if message.msg_type == m.MSG_FOLLOW_UP:
        ptp = PTP(messageType=8, controlField=2, preciseOriginTimestamp_seconds=message.body_sec,
                  preciseOriginTimestamp_nanoseconds=message.body_ns, **header)
        return wire_frame(ptp, False, "02:00:00:00:00:0a", "10.0.0.10")
    requesting = message.requesting_port.to_bytes(10, "big")
    ptp = PTP(messageType=9, controlField=3, messageLength=54,
              receiveTimestamp_seconds=message.body_sec,
              receiveTimestamp_nanoseconds=message.body_ns, **header)
    return wire_frame(ptp, False, "02:00:00:00:00:0a", "10.0.0.10", requesting)


def delay_req_frame(seq_id, domain=0):
    ptp = PTP(messageType=1, controlField=1, domainNumber=domain, clockIdentity=OWN_ID,
              portNumber=OWN_NUMBER, sequenceId=seq_id, logMessageInterval=0x7F)
    return wire_frame(ptp, True, "02:00:00:00:00:0b", "10.0.0.11")


def filler_frame():
    return bytes(Ether(dst="02:00:00:00:00:0c", src="02:00:00:00:00:0d", type=0x0800)
                 / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(sport=1000, dport=2000) / Raw(bytes(40)))


# =============================================================================
# Closed loop
# =============================================================================

@dataclass
class Record:
    index: int
    cycle: int
    error: Fraction
    state: int = None
    offset: int = None


def signed64(high, low):
    return m.signed(high << 32 | low, 64)


class ClosedLoop:
    """The testbench as grandmaster of the slave port, with the model as a check.

    Local cycle c starts at true time c x 2.0833 ns / (1 + ppm 10^-6); the master's
    time runs at the true rate. Each sample is one Sync (one-step or two-step), one
    Delay_Req sent through the slave port's transmit path, and the Delay_Resp.
    """

    def __init__(self, env, ppm=0, path_ns=1_000, jitter_ns=2, two_step=False, seed=1):
        self.env = env
        self.registers = env.registers
        self.plant = Plant(ppm=ppm)
        self.random = random.Random(seed)
        self.path = Fraction(path_ns)
        self.jitter = jitter_ns
        self.two_step = two_step
        self.master = Grandmaster(port=m.port_identity(PARENT_ID, PARENT_NUMBER))
        self.master_time = None
        self.sequence = 0
        self.skipped = 0
        self.records = []
        self.mismatches = []
        self.epoch = 0
        self.matcher = m.Matcher(m.MatchConfig(domain=0, parent_port=self.master.port,
                                               own_port=m.port_identity(OWN_ID, OWN_NUMBER)))
        self.servo = s.Servo(s.ServoConfig(kp=KP_2048, ki=KI_2048, gain_shift=10))

    # =========================================================================
    # Setup
    # =========================================================================

    async def configure(self, step_in_lock=False, holdover_timeout=None, nominal=None):
        registers = self.registers
        await registers.set(r.port_register(SLAVE, r.PORT_CTRL), r.RX_ENABLE | r.TX_ENABLE | r.UDP_IPV4)
        await registers.set(r.SLAVE_PORT, SLAVE)
        await registers.set(r.DOMAIN, 0)
        await self.set_parent(PARENT_ID, PARENT_NUMBER, clear_model=False)
        await registers.set(r.OWN_ID_HI, OWN_ID >> 32)
        await registers.set(r.OWN_ID_LO, OWN_ID & 0xFFFF_FFFF)
        await registers.set(r.OWN_PORT, OWN_NUMBER)
        await registers.set(r.SERVO_KP, KP_2048)
        await registers.set(r.SERVO_KI, KI_2048)
        await registers.set(r.SERVO_SHIFT, SHIFT_2048)
        if holdover_timeout is not None:
            await registers.set(r.HOLDOVER_TIMEOUT, holdover_timeout)
            self.servo.config.holdover_timeout = holdover_timeout
        if nominal is not None:
            await registers.set(r.NOMINAL_INC_HI, nominal >> 32)
            await registers.set(r.NOMINAL_INC_LO, nominal & 0xFFFF_FFFF)
        self.servo.config.step_in_lock = step_in_lock
        await registers.set(r.SERVO_CTRL, r.SERVO_ENABLE | (STEP_IN_LOCK if step_in_lock else 0))
        self.servo.set_enable(True, 0)

        # The first frame after reset is dropped on both paths of the port
        start = self.env.cycle + 8
        await self.env.inject([(start, "rx", SLAVE, filler_frame(), False),
                               (start, "tx", SLAVE, filler_frame(), False)])
        await self.env.cycles(64)

        # Master time now, and the first Sync a little later
        now = self.plant.true_time(self.env.cycle)
        self.master.offset = MASTER_START - now
        self.master_time = MASTER_START + 200 * CYCLE_NS

    async def set_parent(self, identity, number, clear_model=True):
        await self.registers.set(r.PARENT_ID_HI, identity >> 32)
        await self.registers.set(r.PARENT_ID_LO, identity & 0xFFFF_FFFF)
        await self.registers.set(r.PARENT_PORT, number)
        if clear_model:
            self.matcher.configure(parent_port=m.port_identity(identity, number))
            self.servo.clear()

    def change_master(self, offset_ns=0, identity=None, number=None, path_ns=None):
        port = self.master.port if identity is None else m.port_identity(identity, number)
        self.master = Grandmaster(offset=self.master.offset + offset_ns, port=port)
        self.master_time += offset_ns
        if path_ns is not None:
            self.path = Fraction(path_ns)

    # =========================================================================
    # One sample
    # =========================================================================

    def path_now(self):
        return self.path + Fraction(self.random.randint(-1000 * self.jitter, 1000 * self.jitter), 1000)

    def error(self, cycle):
        ptp_time = self.env.trace.ptp_time[cycle]
        tod = (ptp_time >> 30) * SECOND + (ptp_time & ((1 << 30) - 1))
        return tod - self.master.time(self.plant.true_time(cycle))

    async def inject(self, cycle, kind, frame):
        assert self.env.cycle < cycle - 1, f"frame for cycle {cycle} late at {self.env.cycle}"
        await self.env.inject([(cycle, kind, SLAVE, frame, False)])

    async def sample(self, skip=False, during_sync=None):
        """One Sync interval; skip sends nothing. during_sync runs at the Sync's first beat."""
        # Syncs whose time passed during register accesses are not sent
        while self.next_arrival() < self.env.cycle + 64:
            self.master_time += INTERVAL_CYCLES * CYCLE_NS
            self.skipped += 1
        send = self.master_time
        self.master_time += INTERVAL_CYCLES * CYCLE_NS
        self.sequence = (self.sequence + 1) & 0xFFFF
        arrival = self.plant.cycle_at(self.master.true_time(send) + self.path_now())
        if skip:
            await self.env.wait_cycle(arrival)
            return None

        # Sync and Follow_Up
        sync, follow_up = self.master.sync(send, self.sequence, self.two_step)
        await self.inject(arrival, "rx", master_frame(sync))
        if during_sync is not None:
            await self.env.wait_cycle(arrival)
            await during_sync()
        if follow_up is not None:
            await self.inject(arrival + FOLLOW_UP_AFTER, "rx", master_frame(follow_up))

        # Delay_Req through the slave port, and the Delay_Resp
        request_cycle = arrival + DELAY_REQ_AFTER
        await self.inject(request_cycle, "tx", delay_req_frame(self.sequence))
        await self.env.wait_cycle(request_cycle + 6)
        egress = self.egress_cycle(request_cycle)
        reach = self.plant.true_time(egress) + self.path_now()
        response = self.master.delay_resp(self.master.time(reach), self.sequence,
                                          m.port_identity(OWN_ID, OWN_NUMBER))
        # The round trip of a path above about 1.2 us is longer than the compressed Sync
        # interval allows, so its Delay_Resp comes early. No value the core forms changes.
        response_cycle = min(self.plant.cycle_at(reach + TURNAROUND_NS + self.path_now()),
                             egress + RESPONSE_LIMIT)
        await self.inject(response_cycle, "rx", master_frame(response))

        # Status after the delay sample
        await self.env.wait_cycle(response_cycle + STATUS_AFTER)
        record = Record(len(self.records), arrival, self.error(arrival))
        status = await self.status()
        record.state, record.offset = status["state"], status["offset"]
        self.records.append(record)
        await self.check_model(sync, follow_up, response, arrival, status)
        return record

    def egress_cycle(self, request_cycle):
        for cycle in range(request_cycle, request_cycle + 6):
            beats = self.env.trace.tx_out.get(cycle, {})
            if SLAVE in beats and self.env.trace.bit(cycle, STREAM_TX_OUT_READY + SLAVE):
                return cycle
        raise AssertionError(f"Delay_Req of cycle {request_cycle} did not leave the transmit path")

    async def status(self):
        get = self.registers.get
        value = await get(r.SERVO_STATUS)
        return dict(
            state=value & 7,
            loaded=bool(value >> 3 & 1),
            offset=signed64(await get(r.SERVO_OFFSET_HI), await get(r.SERVO_OFFSET_LO)),
            delay=signed64(await get(r.SERVO_DELAY_HI), await get(r.SERVO_DELAY_LO)),
            freq=m.signed(await get(r.SERVO_FREQ), 32),
            integral=m.signed(await get(r.SERVO_INTEGRAL), 32),
            epoch=await get(r.EPOCH),
        )

    async def run(self, count, **options):
        for _ in range(count):
            await self.sample(**options)
        return self.records

    async def run_until_locked(self, limit=LOCK_SAMPLES):
        start = len(self.records)
        for _ in range(limit):
            record = await self.sample()
            if record.state == s.LOCKED:
                return record.index - start
        raise AssertionError(f"not LOCKED within {limit} samples, state "
                             f"{s.STATE_NAMES[self.records[-1].state]}; "
                             + "; ".join(self.mismatches[:3]))

    # =========================================================================
    # Model of the matcher and servo on the recorded timestamps
    # =========================================================================

    async def records_read(self):
        found = {}
        while True:
            words = await self.registers.read_record()
            if not words[0] >> 31 & 1:
                return found
            source, msg_type = words[0] >> 20 & 3, words[0] & 0xF
            seq_id = words[1] & 0xFFFF
            stamp = m.Stamp(words[4] << 32 | words[5], words[6], words[7])
            found[(source, msg_type, seq_id)] = stamp

    async def check_model(self, sync, follow_up, response, arrival, status):
        if os.environ.get("SPS_LOOP_TRACE"):
            LOG.info(f"sample {len(self.records) - 1}: error {float(self.records[-1].error):.3f}, "
                     f"core {status}")
        stamps = await self.records_read()
        sync_stamp = stamps.get((0, m.MSG_SYNC, self.sequence))
        request_stamp = stamps.get((1, m.MSG_DELAY_REQ, self.sequence))
        if sync_stamp is None or request_stamp is None:
            self.mismatches.append(f"sample {len(self.records) - 1}: records missing, {stamps}")
            return
        trace = self.env.trace
        first = [cycle for cycle in range(arrival - 2, arrival + 3) if SLAVE in trace.rx.get(cycle, {})]
        ptp_time = trace.ptp_time[arrival]
        if first[:1] != [arrival]:
            self.mismatches.append(f"sample {len(self.records) - 1}: Sync for cycle {arrival} "
                                   f"has beats in cycles {first}")
        elif (sync_stamp.sec, sync_stamp.ns) != (ptp_time >> 30, ptp_time & ((1 << 30) - 1)):
            self.mismatches.append(f"sample {len(self.records) - 1}: Sync stamp {sync_stamp} "
                                   f"against ptp_time_o {ptp_time >> 30}.{ptp_time & 0x3FFFFFFF}")

        sys_time = self.env.trace.sys_time[arrival]
        epoch = self.epoch
        sync.stamp, sync.epoch = sync_stamp, epoch
        for message in (sync, follow_up):
            if message is None:
                continue
            sample = self.matcher.rx(message, epoch)
            if sample is not None:
                results = self.servo.process(sample, sys_time, epoch)
                if any(isinstance(result, s.Step) for result in results):
                    epoch = (epoch + 1) % 16

        request = m.PtpMessage(m.MSG_DELAY_REQ, 0, source_port=m.port_identity(OWN_ID, OWN_NUMBER),
                               seq_id=self.sequence, stamp=request_stamp, epoch=epoch)
        self.matcher.tx(request, epoch)
        sample = self.matcher.rx(response, epoch)
        if sample is not None:
            self.servo.process(sample, sys_time, epoch)
        self.epoch = status["epoch"]

        expected = dict(state=self.servo.state, loaded=self.servo.loaded, offset=self.servo.offset,
                        delay=self.servo.delay, freq=self.servo.freq_word,
                        integral=self.servo.integral, epoch=epoch)
        differing = {name: (value, status[name]) for name, value in expected.items()
                     if status[name] != value}
        if differing:
            self.mismatches.append(f"sample {len(self.records) - 1}: model, core {differing}")

    def next_arrival(self):
        return self.plant.cycle_at(self.master.true_time(self.master_time) + self.path)

    def software_step(self):
        self.epoch = (self.epoch + 1) % 16
        self.matcher.set_epoch(self.epoch)
        self.servo.set_epoch(self.epoch)

    # =========================================================================
    # Figures
    # =========================================================================

    def held(self, start, count=HOLD_SAMPLES):
        return self.records[start + 1:start + 1 + count]

    def report(self, tag, locked_at, held):
        worst = max(abs(record.error) for record in held)
        states = sorted({s.STATE_NAMES[record.state] for record in held})
        LOG.info(f"{tag}: LOCKED at sample {locked_at}, worst |ToD - master| "
                               f"{float(worst):.3f} ns over {len(held)} samples, states {states}")
        return worst

    def assert_model(self):
        assert not self.mismatches, "; ".join(self.mismatches[:5])


# =============================================================================
# Helpers
# =============================================================================

async def start_loop(dut, **options):
    # The path noise follows the seed that cocotb gave the random module
    seed = options.pop("seed", random.getrandbits(32))
    env = PtpEnv(dut, seed=seed)
    await env.start()
    configure = {name: options.pop(name) for name in ("step_in_lock", "holdover_timeout", "nominal")
                 if name in options}
    loop = ClosedLoop(env, seed=seed, **options)
    await loop.configure(**configure)
    return loop


async def core_counter(loop, index):
    return await loop.registers.get(r.core_counter(index))


async def lock_and_hold(loop, tag, hold=HOLD_SAMPLES):
    locked_at = await loop.run_until_locked()
    start = len(loop.records) - 1
    skipped = loop.skipped
    await loop.run(hold)
    assert loop.skipped == skipped, "Syncs skipped while held"
    held = loop.held(start, hold)
    worst = loop.report(tag, locked_at, held)
    LOG.info(f"{tag}: {await core_counter(loop, r.SERVO_STEPS)} servo steps in all")
    return locked_at, held, worst


def assert_hold(held, worst):
    assert all(record.state == s.LOCKED for record in held), "left LOCKED while held"
    assert worst <= ERROR_LIMIT, f"|ToD - master| reached {float(worst):.3f} ns"


# =============================================================================
# Lock of the whole core
# =============================================================================

@cocotb.test()
async def test_lock_plus_100_ppm(dut):
    """P1, P2: +100 ppm, ToD seconds away, one-step Sync."""
    loop = await start_loop(dut, ppm=100)
    locked_at, held, worst = await lock_and_hold(loop, "+100 ppm")
    assert await core_counter(loop, r.SERVO_STEPS) <= 2
    assert_hold(held, worst)
    loop.assert_model()


@cocotb.test()
async def test_lock_minus_100_ppm_two_step(dut):
    """P1, P2: -100 ppm, ToD seconds away, two-step Sync."""
    loop = await start_loop(dut, ppm=-100, two_step=True)
    locked_at, held, worst = await lock_and_hold(loop, "-100 ppm")
    assert await core_counter(loop, r.SERVO_STEPS) <= 2
    assert_hold(held, worst)
    loop.assert_model()


@cocotb.test()
async def test_lock_nominal_increment_off(dut):
    """-100 ppm through the nominal increment register."""
    nominal = NOMINAL_INC - NOMINAL_INC // 10_000
    loop = await start_loop(dut, nominal=nominal)
    locked_at, held, worst = await lock_and_hold(loop, "nominal -100 ppm")
    assert await core_counter(loop, r.SERVO_STEPS) <= 2
    assert_hold(held, worst)
    loop.assert_model()


# =============================================================================
# Parent changes
# =============================================================================

@cocotb.test()
async def test_p3_parent_seconds_away(dut):
    """P3: locked to A, the parent becomes B, 37 s away; steps in lock disabled."""
    loop = await start_loop(dut, ppm=100)
    await loop.run_until_locked()
    steps = await core_counter(loop, r.SERVO_STEPS)

    loop.change_master(offset_ns=37 * SECOND + 250_000, identity=OTHER_ID, number=OTHER_NUMBER)
    await loop.set_parent(OTHER_ID, OTHER_NUMBER)
    start = len(loop.records)
    locked_at, held, worst = await lock_and_hold(loop, "parent 37 s away", hold=64)
    assert locked_at < LOCK_SAMPLES
    assert await core_counter(loop, r.SERVO_STEPS) - steps <= 2
    assert abs(loop.records[start].error) > 36 * SECOND
    assert_hold(held, worst)
    loop.assert_model()


@cocotb.test()
async def test_p3_parent_longer_path(dut):
    """P3: locked to A over 1 us, the parent becomes B over 3 us."""
    loop = await start_loop(dut, ppm=-100)
    await loop.run_until_locked()
    loop.change_master(identity=OTHER_ID, number=OTHER_NUMBER, path_ns=3_000)
    await loop.set_parent(OTHER_ID, OTHER_NUMBER)
    locked_at, held, worst = await lock_and_hold(loop, "path 1 us to 3 us", hold=64)
    assert locked_at < LOCK_SAMPLES
    assert_hold(held, worst)
    loop.assert_model()


# =============================================================================
# Holdover and software steps
# =============================================================================

@cocotb.test()
async def test_holdover_entry_and_exit(dut):
    """Syncs stop for 24 intervals: HOLDOVER with f = i, exact increments, then relock.

    The ToD error at the first Sync after the holdover must be the error before it plus
    the drift of the frequency words in use against the true rate.
    """
    timeout = 12   # 12,288 ns, about three Sync intervals of system time
    loop = await start_loop(dut, ppm=100, holdover_timeout=timeout)
    await loop.run_until_locked()
    await loop.run(8)
    before = await loop.status()
    assert before["state"] == s.LOCKED
    last = loop.records[-1]

    # Snapshots in holdover
    for _ in range(6):
        await loop.sample(skip=True)
    first = await snapshot_sys(loop)
    for _ in range(18):
        await loop.sample(skip=True)
    second = await snapshot_sys(loop)
    during = await loop.status()
    assert during["state"] == s.HOLDOVER
    assert during["freq"] == during["integral"] == before["integral"]
    increment = NOMINAL_INC + during["integral"]
    elapsed = second - first
    assert elapsed % increment == 0, f"system time moved {elapsed}, not a multiple of {increment}"
    LOG.info(f"holdover: {elapsed // increment} cycles at increment {increment}")

    # First Sync after the holdover: drift at f up to the timeout, then at i
    loop.servo.poll(loop.servo.last_sync_time + (timeout << 26), loop.epoch)
    record = await loop.sample()
    assert record.state in (s.LOCKING, s.LOCKED)
    true_word = loop.plant.period * (1 << 32) - NOMINAL_INC
    entry = last.cycle + Fraction(timeout << 10) / CYCLE_NS
    drift = ((before["freq"] - true_word) * (entry - last.cycle)
             + (before["integral"] - true_word) * (record.cycle - entry)) / (1 << 32)
    LOG.info(f"holdover: error {float(last.error):.3f} ns before, {float(record.error):.3f} ns "
             f"after, drift of the words {float(drift):.3f} ns")
    assert abs(record.error - last.error - drift) <= 5

    # Relock
    start = len(loop.records)
    for _ in range(LOCK_SAMPLES):
        record = await loop.sample()
        if record.state == s.LOCKED and abs(record.error) <= ERROR_LIMIT:
            break
    else:
        raise AssertionError("not back within 10 ns in LOCKED after the holdover")
    await loop.run(64)
    held = loop.held(len(loop.records) - 65, 64)
    worst = loop.report("after holdover", len(loop.records) - 65 - start, held)
    assert_hold(held, worst)
    loop.assert_model()


async def snapshot_sys(loop, cycle=False):
    """System time of a snapshot, and with cycle the cycle it was taken from."""
    await loop.registers.set(r.CLOCK_CMD, r.clock_cmd_word(r.CMD_SNAPSHOT))
    command = loop.env.trace.write_resps[-1][0]
    high = await loop.registers.get(r.SNAP_SYS_HI)
    middle = await loop.registers.get(r.SNAP_SYS_MID)
    low = await loop.registers.get(r.SNAP_SYS_FRAC)
    value = high << 64 | middle << 32 | low
    return (value, command + 1) if cycle else value


@cocotb.test()
async def test_software_step_in_lock(dut):
    """A software STEP of +1 ms in LOCKED: eight offsets beyond the step threshold, then back."""
    loop = await start_loop(dut, ppm=100)
    await loop.run_until_locked()
    await loop.run(4)
    await loop.registers.clock_step(0, 1_000_000)
    loop.software_step()
    assert await core_counter(loop, r.SW_STEPS) == 1

    for _ in range(8):
        await loop.sample()
    assert s.UNLOCKED in [record.state for record in loop.records[-8:]]
    locked_at, held, worst = await lock_and_hold(loop, "after software step", hold=64)
    assert_hold(held, worst)
    loop.assert_model()


@cocotb.test()
async def test_p4_software_set_with_sample_in_servo(dut):
    """P4: the ToD is set while a sample that asks for a -0.6 s step crosses the core.

    The SET is issued 0 to 62 cycles after the Sync's first beat. Depending on that time
    the sample is dropped at the take, its step is dropped at the clock, or the step is
    applied before the SET; in every case the ToD follows the SET.
    """
    loop = await start_loop(dut, ppm=100, step_in_lock=True)
    await loop.run_until_locked()
    counters = (r.SERVO_STEPS, r.RESULT_STALE, r.STEP_OVERRIDDEN, r.SAMPLE_STALE)
    outcomes = {}

    for delay in range(0, 64, 2):
        await loop.run(1)

        # ToD 0.6 s ahead, and the SET operands ready for the next Sync
        await loop.registers.clock_step(0, 600_000_000)
        loop.software_step()
        arrival = loop.next_arrival()
        while arrival < loop.env.cycle + 160:
            loop.master_time += INTERVAL_CYCLES * CYCLE_NS
            arrival = loop.next_arrival()
        value = int(loop.master.time(loop.plant.true_time(arrival + delay + 8)))
        await loop.registers.clock_value(value // SECOND, value % SECOND)
        before = {index: await core_counter(loop, index) for index in counters}
        epoch = await loop.registers.get(r.EPOCH)

        async def set_tod():
            if delay:
                await loop.env.cycles(delay)
            await loop.registers.set(r.CLOCK_CMD, r.clock_cmd_word(r.CMD_SET))

        await loop.sample(during_sync=set_tod)
        after = {index: await core_counter(loop, index) - before[index] for index in counters}
        epochs = (await loop.registers.get(r.EPOCH) - epoch) % 16
        error = loop.error(loop.env.cycle - 1)
        assert abs(error) < 1_000, f"SET {delay} cycles after the Sync: ToD {float(error)} ns off"

        # Which of the legal outcomes
        if after[r.SAMPLE_STALE] == 1 and after[r.SERVO_STEPS] == 0 and epochs == 1:
            outcome = "sample dropped at the take"
        elif (after[r.SERVO_STEPS] == 1 and after[r.RESULT_STALE] + after[r.STEP_OVERRIDDEN] == 1
              and epochs == 1):
            outcome = "step dropped at the clock"
        elif after[r.SERVO_STEPS] == 1 and epochs == 2:
            outcome = "step applied before the SET"
        else:
            raise AssertionError(f"SET {delay} cycles after the Sync: counters {after}, "
                                 f"{epochs} epochs")
        outcomes.setdefault(outcome, []).append(delay)
        loop.mismatches.clear()

    LOG.info(f"P4 SET timing: {outcomes}")
    assert "step dropped at the clock" in outcomes, "no SET met a servo step in flight"


def sync_take_cycle(trace, arrival):
    """Take of a one-step Sync's sample: the message leaves the tap three cycles after
    the last beat, the matcher a cycle later plus nine, and the servo takes it next."""
    for cycle in range(arrival, arrival + 64):
        beat = trace.rx.get(cycle, {}).get(SLAVE)
        if beat is not None and beat.last:
            return cycle + 3 + 1 + m.SAMPLE_LATENCY + 1
    raise AssertionError(f"Sync of cycle {arrival} has no last beat")


@cocotb.test()
async def test_p4_disable_with_update_in_flight(dut):
    """P4: the servo is disabled while a sample crosses the core.

    The disable is issued 0 to 31 cycles after the Sync's first beat. Two snapshots around
    the Sync give the cycle from which the clock used the sample's frequency update, if it
    did. For a take in t (the 14th cycle after the Sync's last beat) and a disable with
    command cycle k, the sample is discarded for k <= t, its update withheld for
    k in t + 1 .. t + 10, dropped at the clock for k = t + 11 and used from t + 15 later.
    Each disable follows a re-enable and the move to LOCKING, so the tested sample is a PI
    update, never a step.
    """
    loop = await start_loop(dut, ppm=100)
    await loop.run_until_locked()
    counters = (r.SERVO_SAMPLES, r.RESULT_STALE, r.SERVO_STEPS)
    outcomes = {}
    wrong = []

    for delay in range(32):
        await loop.registers.set(r.SERVO_CTRL, r.SERVO_ENABLE)
        loop.servo.set_enable(True, (await loop.status())["freq"])

        # The enable clears the filter, and the first offset formed with the
        # reloaded filter may be stepped out, so the tested Sync waits for LOCKING
        for _ in range(RELOCK_SAMPLES):
            if (await loop.sample()).state in (s.LOCKING, s.LOCKED):
                break
        else:
            raise AssertionError(f"disable {delay} cycles after the Sync: no LOCKING after the enable")
        old = (await loop.status())["freq"]
        before = {index: await core_counter(loop, index) for index in counters}
        first, first_cycle = await snapshot_sys(loop, cycle=True)
        marks = {}

        async def disable():
            if delay:
                await loop.env.cycles(delay)
            await loop.registers.set(r.SERVO_CTRL, 0)
            marks["disable"] = loop.env.trace.write_resps[-1][0]

        record = await loop.sample(during_sync=disable)
        take = sync_take_cycle(loop.env.trace, record.cycle)
        loop.servo.set_enable(False)
        new = (await loop.status())["freq"]
        second, second_cycle = await snapshot_sys(loop, cycle=True)
        after = {index: await core_counter(loop, index) - before[index] for index in counters}

        # Cycle from which the new word was used, if it was
        extra = second - first - (second_cycle - first_cycle) * (NOMINAL_INC + old)
        used = None
        if extra:
            assert new != old and extra % (new - old) == 0, \
                f"disable {delay} cycles after the Sync: increments fit neither word"
            used = second_cycle - extra // (new - old)

        if after[r.SERVO_STEPS]:
            wrong.append(f"disable {delay} cycles after the Sync: the tested sample was a step")
        if after[r.SERVO_SAMPLES] == 0:
            outcome = "sample discarded before the take"
        elif used is not None:
            assert used - 4 <= marks["disable"], \
                (f"disable {delay} cycles after the Sync: the update was used from cycle {used}, "
                 f"after the disable of cycle {marks['disable']}")
            outcome = "update used before the disable"
        elif after[r.RESULT_STALE] == 1:
            outcome = "update dropped at the clock"
        else:
            outcome = "update withheld"
        outcomes.setdefault(outcome, []).append(delay)
        loop.mismatches.clear()

        # Outcome due for the command cycle of the disable
        k = marks["disable"] - take
        if k <= 0:
            due = "sample discarded before the take"
        elif k <= s.FREQ_AFTER_TAKE - 1:
            due = "update withheld"
        elif k == s.FREQ_AFTER_TAKE:
            due = "update dropped at the clock"
        else:
            due = "update used before the disable"
        if outcome != due or (used is not None and used != take + s.FREQ_AFTER_TAKE + 4):
            wrong.append(f"disable in t + {k}: {outcome}, used from {used}, expected {due}")

    LOG.info(f"P4 disable timing: {outcomes}")
    assert not wrong, "; ".join(wrong)
    assert {"update withheld", "update dropped at the clock"} <= set(outcomes), \
        "no disable met a servo update in flight"


# =============================================================================
# Disable against a servo step in flight
# =============================================================================

STEP_OFFSET_NS = 500_000
INITIAL_DELAY_NS = 800
CLOCK_START_SEC = 1_700_000_000
SYNC_AFTER = 48
SETTLE_AFTER_TAKE = 40
DISABLE_DELAYS = range(0, 7)

# SERVO_SAMPLES, SERVO_STEPS, RESULT_STALE and applied steps of each outcome
OUTCOME_COUNTS = {
    "sample discarded before the take": (0, 0, 0, 0),
    "step withheld":                    (1, 0, 0, 0),
    "step dropped at the clock":        (1, 1, 1, 0),
    "step applied":                     (1, 1, 0, 1),
}


def tod_ns(ptp_time):
    return (ptp_time >> 30) * SECOND + (ptp_time & ((1 << 30) - 1))


def step_ns(step):
    return m.signed(step.sec, 48) * SECOND + step.ns + Fraction(step.frac, 1 << 32)


def datasheet_outcome(delay):
    """Fate of the step of a sample taken in t for a disable with command cycle t + delay."""
    if delay <= 0:
        return "sample discarded before the take"
    if delay < s.STEP_AFTER_TAKE:
        return "step withheld"
    if delay == s.STEP_AFTER_TAKE:
        return "step dropped at the clock"
    return "step applied"


def model_step_outcome(trace, sync, epoch, enable_cycle, take, disable_cycle):
    """Counts of the cycle model of the servo, and the steps that the clock applies."""
    matcher = m.Matcher(m.MatchConfig(domain=0, parent_port=m.port_identity(PARENT_ID, PARENT_NUMBER)))
    sample = matcher.rx(sync, epoch)
    assert sample is not None and not sample.far, f"Sync gives no near sample: {matcher.events}"
    servo = s.ServoCycles(s.ServoConfig(initial_delay=INITIAL_DELAY_NS))
    presented = []
    for cycle in range(enable_cycle, take + SETTLE_AFTER_TAKE):
        enable = cycle < disable_cycle
        arriving = sample if cycle == take - 1 else None
        for result in servo.cycle(cycle, enable, epoch, trace.sys_time[cycle], sample=arriving):
            assert isinstance(result, s.Step), f"unexpected result {result} in cycle {cycle}"
            presented.append((cycle, result, enable and result.epoch == epoch))

    # A result that reaches the clock while ENABLE is clear is dropped there
    applied = [step for _, step, kept in presented if kept]
    counts = (servo.counters["sample_taken"], servo.counters["step"],
              len(presented) - len(applied), len(applied))
    return counts, applied


async def step_against_disable(env, delay):
    registers = env.registers
    trace = env.trace
    parent = m.port_identity(PARENT_ID, PARENT_NUMBER)

    # Reset and configuration, filter not loaded
    await env.reset()
    await registers.clock_set(CLOCK_START_SEC, 0)
    await registers.port_ctrl(SLAVE, r.RX_ENABLE | r.UDP_IPV4)
    await registers.set(r.SLAVE_PORT, SLAVE)
    await registers.set(r.PARENT_ID_HI, PARENT_ID >> 32)
    await registers.set(r.PARENT_ID_LO, PARENT_ID & 0xFFFF_FFFF)
    await registers.set(r.PARENT_PORT, PARENT_NUMBER)
    await registers.set(r.INITIAL_DELAY, INITIAL_DELAY_NS)
    await registers.set(r.SERVO_CTRL, r.SERVO_ENABLE)
    enable_cycle = trace.write_resps[-1][0]
    await env.inject([(env.cycle + 8, "rx", SLAVE, filler_frame(), False)])
    await env.cycles(32)
    epoch = await registers.get(r.EPOCH)

    # Latency from issue to command cycle, measured from the phase used for the disable
    issued = env.cycle + 1
    await env.wait_cycle(issued)
    await registers.set(r.IRQ_MASK, 0)
    latency = trace.write_resps[-1][0] - issued

    # One-step Sync whose origin is 500 us plus the initial delay behind the local time
    arrival = env.cycle + SYNC_AFTER
    last = trace.cycles - 1
    local = tod_ns(trace.ptp_time[last]) + (arrival - last) * CYCLE_NS
    origin_sec, origin_ns = divmod(int(local) - STEP_OFFSET_NS - INITIAL_DELAY_NS, SECOND)
    sync = m.PtpMessage(m.MSG_SYNC, 0, False, 0, parent, delay + 1, origin_sec, origin_ns)
    await env.inject([(arrival, "rx", SLAVE, master_frame(sync), False)])
    await env.wait_cycle(arrival + 4)
    take = sync_take_cycle(trace, arrival)

    # Disable with command cycle t + delay
    issue = take + delay - latency
    assert env.cycle < issue, f"disable for t + {delay} cannot be issued in time"
    await env.wait_cycle(issue)
    await registers.set(r.SERVO_CTRL, 0)
    disable_cycle = trace.write_resps[-1][0]
    assert disable_cycle == take + delay, \
        f"disable landed in cycle {disable_cycle}, not t + {delay} = {take + delay}"

    # Core after the sample
    await env.wait_cycle(take + SETTLE_AFTER_TAKE)
    counters = {index: await registers.get(r.core_counter(index))
                for index in (r.SERVO_SAMPLES, r.SERVO_STEPS, r.RESULT_STALE, r.STEP_OVERRIDDEN,
                              r.SAMPLE_STALE)}
    irq_status = await registers.get(r.IRQ_STATUS)
    epochs = (await registers.get(r.EPOCH) - epoch) % 16
    words = await registers.read_record()
    assert words[0] >> 31 & 1 and words[0] >> 20 & 3 == 0 and words[0] & 0xF == m.MSG_SYNC, \
        f"no receive record of the Sync: word 0 {words[0]:#010x}"
    sync.stamp, sync.epoch = m.Stamp(words[4] << 32 | words[5], words[6], words[7]), epoch

    # Model and datasheet
    expected, applied = model_step_outcome(trace, sync, epoch, enable_cycle, take, disable_cycle)
    outcome = datasheet_outcome(delay)
    problems = []
    if expected != OUTCOME_COUNTS[outcome]:
        problems.append(f"model gives {expected} against the datasheet's {OUTCOME_COUNTS[outcome]}")

    seen = (counters[r.SERVO_SAMPLES], counters[r.SERVO_STEPS], counters[r.RESULT_STALE], epochs)
    if seen != expected:
        problems.append(f"SERVO_SAMPLES, SERVO_STEPS, RESULT_STALE, epochs {seen}, model {expected}")
    if counters[r.STEP_OVERRIDDEN] or counters[r.SAMPLE_STALE]:
        problems.append(f"STEP_OVERRIDDEN {counters[r.STEP_OVERRIDDEN]}, "
                        f"SAMPLE_STALE {counters[r.SAMPLE_STALE]}")
    step_bit = irq_status >> r.IRQ_SERVO_STEP & 1
    if step_bit != (expected[1] > 0):
        problems.append(f"IRQ_STATUS.SERVO_STEP {step_bit} with {expected[1]} steps sent")

    # ToD moves by the nominal increment alone, except at an applied step
    window = range(take, take + SETTLE_AFTER_TAKE - 1)
    pulses = sum(trace.misc[cycle] >> MISC_STEP & 1 for cycle in window)
    jumps = [(cycle + 1, tod_ns(trace.ptp_time[cycle + 1]) - tod_ns(trace.ptp_time[cycle]))
             for cycle in window]
    jumps = [(cycle, size) for cycle, size in jumps if size not in (2, 3)]
    if pulses != len(applied) or len(jumps) != len(applied):
        problems.append(f"{pulses} ptp_step_o pulses and ToD jumps {jumps}, "
                        f"{len(applied)} steps applied")
    elif applied and abs(jumps[0][1] - step_ns(applied[0]) - CYCLE_NS) >= 2:
        problems.append(f"ToD jumped {jumps[0][1]} ns for a step of {float(step_ns(applied[0])):.3f} ns")

    LOG.info(f"disable in t + {delay}: {outcome} due, core counts {seen}")
    return outcome, [f"disable in t + {delay}: {problem}" for problem in problems]


@cocotb.test()
async def test_p4_disable_with_step_in_flight(dut):
    """P4: the servo is disabled while a +500 us offset is being stepped out.

    The disable has command cycle t + 0 to t + 6 for the take in t, each after a reset.
    A disable in t + 1 to t + 4 withholds the step, so it is neither counted in SERVO_STEPS
    nor sets SERVO_STEP. In t + 5 the step is sent and dropped at the clock.
    """
    env = PtpEnv(dut, seed=random.getrandbits(32))
    await env.start()
    due = {}
    wrong = []
    for delay in DISABLE_DELAYS:
        outcome, problems = await step_against_disable(env, delay)
        due.setdefault(outcome, []).append(delay)
        wrong += problems

    LOG.info(f"P4 disable against a step, outcomes due: {due}")
    assert not wrong, "; ".join(wrong)
