# =============================================================================
# test_full_scale.py : all 512 flows, full buffer, live lookup changes
# =============================================================================

import os
import random
import time
from pathlib import Path
from collections import defaultdict
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from env import Env, bring_up
from scoreboard import Scoreboard
from sps_model import params as p
from sps_model.counters import Group, Rx
from sps_model.egress import rewrite
from sps_model.parser import lookup_key
from test_datapath import config
from traffic import make_flow

LONG = os.environ.get("SPS_LONG", "") not in ("", "0")
BUILD = Path(os.environ.get("SPS_BUILD", "."))
SEED = 512

# Ring sizes and how many flows get each, 16,384 slots in all
RING_PLAN = [(1024, 2), (512, 4), (256, 8), (64, 16), (32, 180), (16, 160), (8, 82), (4, 60)]

ROUND_GAP = 10                  # cycles between frames of one leg
DELAY_NS = 12_000
SKEW_NS = 3_000
LOSS = 0.08
EXTRA_KEYS = 1024
SLOW_PORT_RATE = 0x28F5C290     # 0.16 ns per byte, half the port's 100 Gb/s
SLOW_NS = 6_000
MOVED_INSERTS = 48
RECREATED = 24 if LONG else 6
TAIL_ROUNDS = 30 if LONG else 2


@dataclass
class Stream:
    """One source, sent on both legs, and the flow epoch it feeds."""

    flow: object
    epoch: int = 0
    exempt: bool = False


@dataclass
class FullScaleState:
    streams: list
    params: dict
    expected: dict = field(default_factory=lambda: defaultdict(dict))
    required: dict = field(default_factory=lambda: defaultdict(dict))
    ended: dict = field(default_factory=dict)
    frames_per_leg: list = field(default_factory=lambda: [0, 0])
    extra: list = field(default_factory=list)
    moved_keys: int = 0
    commits: int = 0
    peak_keys: int = 0
    running: bool = True
    changes: list = field(default_factory=list)


def ring_layout(generator):
    sizes = [size for size, count in RING_PLAN for _ in range(count)]
    assert len(sizes) == p.NUM_FLOWS and sum(sizes) == p.NUM_SLOTS
    bases = []
    base = 0
    for size in sizes:
        bases.append(base)
        base += size
    rings = list(zip(bases, sizes))
    generator.shuffle(rings)
    return rings


def epoch_ssrc(flow, epoch):
    return 0xC0DE0000 | epoch << 9 | flow


# =============================================================================
# Register traffic
# =============================================================================

class Software:
    """Batched register writes, staged key commits and flow lifecycle."""

    def __init__(self, env, registers, state):
        self.env = env
        self.registers = registers
        self.state = state
        self.staged = [None] * 18
        self.batch = []
        self.batch_positions = set()

    async def post(self, writes):
        """Issue writes back to back and wait for all responses."""
        events = [self.registers.master.init_write(p.REGISTER_BY_NAME[name].address,
                                                    (value & 0xFFFFFFFF).to_bytes(4, "little"))
                  for name, value in writes]
        for event in events:
            await event.wait()
            assert int(event.data.resp) == 0, "register write refused"

    async def write_params(self, flow, params):
        writes = [(f"FLOW_PARAM{index}", value) for index, value in enumerate(params.to_regs())
                  if self.staged[index] != value]
        await self.post(writes)
        for index, value in enumerate(params.to_regs()):
            self.staged[index] = value
        await self.registers.flow_command(flow, p.FLOW_WRITE)
        self.env.memory_monitor.set_ring(flow, params.ring_base, params.ring_size)
        self.state.params[flow] = params

    # =========================================================================
    # Lookup commits
    # =========================================================================

    async def flush(self):
        if not self.batch:
            return
        writes = self.batch
        self.batch = []
        self.batch_positions = set()
        post = []
        for write in writes:
            post += [("LK_KEY_IP", write.key_ip), ("LK_KEY_PORT", write.key_port),
                     ("LK_ENTRY", write.entry_reg), ("LK_CMD", p.LK_STAGE)]
        await self.post(post)
        status = await self.registers.get("LK_STATUS")
        assert status & 0xF == len(writes), f"LK_STATUS {status:#x} after {len(writes)} stages"
        await self.post([("IRQ_STATUS", 1 << p.IRQ_COMMIT_DONE), ("LK_CMD", p.LK_COMMIT)])
        for _ in range(1000):
            if await self.registers.get("IRQ_STATUS") & (1 << p.IRQ_COMMIT_DONE):
                break
        else:
            raise AssertionError("COMMIT_DONE never set")
        await self.registers.set("IRQ_STATUS", 1 << p.IRQ_COMMIT_DONE)
        self.env.memory_monitor.note_keys(writes)
        self.state.commits += 1
        live = sum(entry.valid for way in self.env.table.ways for entry in way)
        self.state.peak_keys = max(self.state.peak_keys, live)

    async def stage(self, writes):
        """Add one insert's or delete's writes, committing first when they do not fit."""
        positions = {(write.way, write.index) for write in writes}
        if len(self.batch) + len(writes) > p.LK_STAGE_DEPTH or positions & self.batch_positions:
            await self.flush()
        self.env.table.commit(writes)
        self.batch += writes
        self.batch_positions |= positions

    async def insert(self, leg, ip, port, flow):
        writes = self.env.table.plan_insert(lookup_key(leg, ip, port), flow)
        assert writes is not None, f"no cuckoo placement for {ip:#x}:{port}"
        if len(writes) > 1:
            self.state.moved_keys += len(writes) - 1
            await self.flush()
        await self.stage(writes)

    async def delete(self, leg, ip, port):
        await self.stage(self.env.table.plan_delete(lookup_key(leg, ip, port)))


# =============================================================================
# Stimulus
# =============================================================================

async def traffic(env, state, generator):
    """One frame of each stream per round on each leg, with loss and a lagging leg."""
    round_index = 0
    lag = [0, env_cycles(SKEW_NS)]
    while state.running:
        if round_index % 4 == 2:
            lag.reverse()
        start = env.cycle + 20
        schedule = []
        order = list(state.streams)
        generator.shuffle(order)
        for position, stream in enumerate(order):
            flow = stream.flow
            cycle = start + position * ROUND_GAP
            ns = cycle * 25 // 12
            frame = flow.frame(seq=flow.seq, timestamp=ns * flow.clock_hz // 10**9)
            legs = [leg for leg in (0, 1) if generator.random() >= LOSS]
            key = (flow.flow, stream.epoch)
            datagram = frame[14:]
            state.expected[key][rewrite(datagram, state.params[flow.flow])] = flow.seq
            if legs and not stream.exempt:
                state.required[key][flow.seq] = cycle
            for leg in legs:
                schedule.append((cycle + lag[leg], leg, frame, False))
                state.frames_per_leg[leg] += 1
            flow.seq = (flow.seq + 1) & 0xFFFF
        await env.play(schedule)
        round_index += 1


def env_cycles(ns):
    return ns * 12 // 25


async def lookup_and_lifecycle(env, software, state, generator):
    """Insert keys with moves, re-create flows, then delete half of the inserted keys."""
    pending_moves = MOVED_INSERTS
    recreate = generator.sample(range(p.NUM_FLOWS), RECREATED)
    recreate_every = EXTRA_KEYS // (len(recreate) + 1)
    inserted = 0
    attempts = 0
    while inserted < EXTRA_KEYS:
        leg = generator.randrange(2)
        ip = 0xEF020000 | generator.randrange(1 << 16)
        port = generator.randrange(1024, 65536)
        flow = generator.randrange(p.NUM_FLOWS)
        if env.table.find(lookup_key(leg, ip, port)) is not None:
            continue
        writes = env.table.plan_insert(lookup_key(leg, ip, port), flow)
        if writes is None:
            continue
        attempts += 1
        # Prefer inserts that move live keys until enough have moved
        if pending_moves and len(writes) == 1 and attempts % 64:
            continue
        if len(writes) > 1:
            pending_moves -= 1
        await software.insert(leg, ip, port, flow)
        state.extra.append((leg, ip, port))
        inserted += 1
        if recreate and inserted % recreate_every == 0:
            await software.flush()
            await recreate_flow(env, software, state, recreate.pop())
    await software.flush()
    while recreate:
        await recreate_flow(env, software, state, recreate.pop())

    # Delete half of the inserted keys
    generator.shuffle(state.extra)
    for leg, ip, port in state.extra[:EXTRA_KEYS // 2]:
        await software.delete(leg, ip, port)
    await software.flush()


async def recreate_flow(env, software, state, number):
    """Delete a flow by the datasheet's steps and create it again with a new key and source."""
    registers = software.registers
    stream = state.streams[number]
    flow = stream.flow
    stream.exempt = True
    state.ended[(number, stream.epoch)] = env.cycle
    for leg in range(2):
        await software.delete(leg, flow.rx_ip, flow.rx_port)
    await software.flush()
    # The model takes each change at the time its command completed
    changes = state.changes
    changes += [(env.now(env.cycle), "remove_key", (leg, flow.rx_ip, flow.rx_port, number))
                for leg in range(2)]
    changes.append((env.now(env.cycle), "disable", number))
    await registers.flow_command(number, p.FLOW_DISABLE)
    assert await registers.wait_idle(number), f"flow {number} stays busy after DISABLE"

    stream.epoch += 1
    params = flow.params.copy(ssrc=epoch_ssrc(number, stream.epoch))
    flow.params = params
    flow.rx_port += 1
    flow.ssrc += 0x10000
    flow.seq = (flow.seq + 20000) & 0xFFFF
    await software.write_params(number, params)
    changes.append((env.now(env.cycle), "params", (number, params)))
    changes.append((env.now(env.cycle), "enable", number))
    await registers.flow_command(number, p.FLOW_ENABLE)
    for leg in range(2):
        await software.insert(leg, flow.rx_ip, flow.rx_port, number)
    await software.flush()
    changes += [(env.now(env.cycle), "add_key", (leg, flow.rx_ip, flow.rx_port, number))
                for leg in range(2)]
    stream.exempt = False


# =============================================================================
# Checks
# =============================================================================

def match_departures(env, scoreboard, model):
    """Pair each transmitted frame with the model's departure of the same bytes.

    Returns the frames that the model does not send.
    """
    sent = {(item.flow, bytes(item.frame)): item for item in model.sent}
    unmatched = []
    for frame in env.tx:
        flow = scoreboard.flow_of(frame)
        item = sent.pop((flow, bytes(frame.data)), None)
        if item is None:
            unmatched.append((frame, flow))
        else:
            scoreboard.matched[flow].append((item, frame))
    return unmatched


def serial_ascending(seqs):
    return all(0 < (later - earlier) & 0xFFFF < 0x8000 for earlier, later in zip(seqs, seqs[1:]))


def check_port(env, state, scoreboard):
    errors = []
    epoch_of = {}
    for stream in state.streams:
        for epoch in range(stream.epoch + 1):
            epoch_of[(stream.flow.flow, epoch_ssrc(stream.flow.flow, epoch))] = epoch
    delivered = defaultdict(list)
    for frame in env.tx:
        flow = scoreboard.flow_of(frame)
        offset = 18 if frame.data[12:14] == b"\x81\x00" else 14
        ssrc = int.from_bytes(frame.data[offset + 36:offset + 40], "big")
        epoch = epoch_of.get((flow, ssrc))
        if flow is None or epoch is None:
            errors.append(f"cycle {frame.first_cycle}: frame of no flow epoch")
            continue
        seq = state.expected[(flow, epoch)].get(bytes(frame.data))
        if seq is None:
            errors.append(f"cycle {frame.first_cycle}: flow {flow} epoch {epoch} sent a frame "
                          f"that no source of it sent (misrouted or corrupted)")
            continue
        delivered[(flow, epoch)].append(seq)

    for key, seqs in delivered.items():
        if not serial_ascending(seqs):
            errors.append(f"flow {key[0]} epoch {key[1]}: not once and ascending, {seqs[:12]}")
    # A deleted epoch owes only the packets that were due before its deletion began
    lost = 0
    owed = 0
    for key, required in state.required.items():
        end = state.ended.get(key)
        if end is not None:
            required = {seq: cycle for seq, cycle in required.items()
                        if cycle + env_cycles(DELAY_NS + SKEW_NS + 10_000) < end}
        owed += len(required)
        missing = set(required) - set(delivered.get(key, []))
        if missing:
            lost += len(missing)
            errors.append(f"flow {key[0]} epoch {key[1]}: {len(missing)} packets lost, "
                          f"seq {sorted(missing)[:6]}")
    return errors, sum(len(seqs) for seqs in delivered.values()), owed, lost


@cocotb.test()
async def full_scale_run(dut):
    """512 flows on all 16,384 slots, 1,024 then 2,048 keys, commits and re-creation in traffic."""
    generator = random.Random(SEED)
    env = Env(dut, seed=SEED)
    cfg = config()
    flows = []
    for number, (base, size) in enumerate(ring_layout(generator)):
        flow = make_flow(number, ring_base=base, ring_log=size.bit_length() - 1, delay=DELAY_NS,
                         rate_x=1.0, rate_t=20.0, tau=2_000, payload=70 + 20 * (number % 5),
                         class_two=int(number % 4 == 0), vlan_en=int(number % 3 == 0))
        flow.params = flow.params.copy(ssrc=epoch_ssrc(number, 0))
        flow.seq = generator.randrange(1 << 16)
        flows.append(flow)
    # The model starts every flow from these, and re-created flows change later
    initial = {flow.flow: (flow.params, flow.rx_ip, flow.rx_port) for flow in flows}
    registers = await bring_up(env, cfg, [], keys=False)
    state = FullScaleState([Stream(flow) for flow in flows], {})
    software = Software(env, registers, state)

    # Flows, then both legs' keys of each, 1,024 keys
    for flow in flows:
        await software.write_params(flow.flow, flow.params)
        await registers.flow_command(flow.flow, p.FLOW_ENABLE)
    for flow in flows:
        for leg in range(2):
            await software.insert(leg, flow.rx_ip, flow.rx_port, flow.flow)
    await software.flush()
    setup_cycles = env.cycle
    dut._log.info("set up at cycle %d, %d commits", setup_cycles, state.commits)

    # Traffic while software changes the lookup and re-creates flows
    task = cocotb.start_soon(traffic(env, state, generator))
    await lookup_and_lifecycle(env, software, state, generator)
    changes_done = env.cycle

    # The port runs at half its rate for a while, so that packets of both
    # classes wait in the scheduler and the order check has departures to
    # judge. The flows and their rings are sized for 100 Gb/s, and the backlog
    # of about 3 us clears within the tail.
    await registers.set("PORT_RATE_LO", SLOW_PORT_RATE)
    await env.wait_cycles(env_cycles(SLOW_NS))
    await registers.set("PORT_RATE_LO", cfg.port_rate & 0xFFFFFFFF)
    for _ in range(TAIL_ROUNDS * p.NUM_FLOWS * ROUND_GAP - env_cycles(SLOW_NS)):
        await RisingEdge(dut.clk_i)
    state.running = False
    await task
    await env.wait_cycles(env_cycles(DELAY_NS + 20_000))

    # Port: nothing misrouted, once and ascending, nothing of an unchanged key lost
    scoreboard = Scoreboard(env, cfg, flows, dut._log)
    scoreboard.ready_cycle = env.ready_cycle
    errors, delivered, required, lost = check_port(env, state, scoreboard)
    scoreboard.check_port_conformance()

    # Class and due-date order of every departure of the 512 flows, against
    # the due dates and entry times of the model, which takes the software's
    # changes at the times they completed
    model_start = time.monotonic()
    model = scoreboard.run_model(initial=initial, events=state.changes)
    unmatched = match_departures(env, scoreboard, model)
    model_seconds = time.monotonic() - model_start
    for frame, flow in unmatched:
        errors.append(f"cycle {frame.first_cycle}: flow {flow} sent a frame that the model "
                      f"does not send")
    counts = scoreboard.check_scheduling()
    if await registers.get("IRQ_STATUS") & (1 << p.IRQ_LATE_LAUNCH):
        errors.append("a late launch leaves departure times unknown")
    if not (counts["class"] and counts["due"]):
        errors.append(f"a scheduling rule was never exercised: {counts}")

    # Counters
    for leg in range(2):
        frames = await registers.counter(Group.LEG, Rx.FRAME, leg)
        if frames != state.frames_per_leg[leg]:
            errors.append(f"leg {leg}: RXC_FRAME {frames}, {state.frames_per_leg[leg]} sent")
        for reason in (Rx.BUF_OVERFLOW, Rx.DESC_OVERFLOW):
            value = await registers.counter(Group.LEG, reason, leg)
            if value:
                errors.append(f"leg {leg}: {reason.name} {value}")
    # Every counter of the legs and of all 512 flows, against the model, and
    # the transmit counters against the port
    counter_start = time.monotonic()
    await scoreboard.check_counters(registers)
    counter_seconds = time.monotonic() - counter_start
    errors += scoreboard.errors
    errors += env.violations

    # The run reached the sizes it is meant to cover
    if state.peak_keys != 2 * p.NUM_FLOWS + EXTRA_KEYS:
        errors.append(f"{state.peak_keys} keys at most in the lookup")
    if state.moved_keys < MOVED_INSERTS:
        errors.append(f"only {state.moved_keys} live keys moved by inserts")
    if required < len(flows) * 4:
        errors.append(f"only {required} packets were owed delivery")

    monitor = env.memory_monitor
    if monitor.checked_writes < len(env.aw) - 64 or monitor.checked_reads < len(env.ar) - 64:
        errors.append(f"memory monitor checked {monitor.checked_writes} of {len(env.aw)} writes "
                      f"and {monitor.checked_reads} of {len(env.ar)} reads")
    report = (f"setup {setup_cycles} cycles, changes until {changes_done}, end {env.cycle}; "
              f"{state.commits} commits, {state.moved_keys} keys moved, {state.peak_keys} keys "
              f"at most; {len(state.ended)} flows re-created; {state.frames_per_leg} frames per "
              f"leg, {delivered} delivered, {required} required, {lost} of them lost; "
              f"{monitor.checked_writes} writes and {monitor.checked_reads} reads checked "
              f"against the rings; {len(env.tx) - len(unmatched)} departures of "
              f"{len(scoreboard.matched)} flows checked for order, waiting packets put behind "
              f"a departure by class {counts['class']}, due date {counts['due']}, entry order "
              f"{counts['entry']}, too close to compare {counts['close']}, released together "
              f"{counts['together']}; model {model_seconds:.0f} s, counters of "
              f"{len(scoreboard.flows)} flows read in {counter_seconds:.0f} s")
    dut._log.info(report)
    (BUILD / "full_scale.txt").write_text(report + "\n")
    assert not errors, f"{len(errors)} errors, first: " + "; ".join(errors[:5])
