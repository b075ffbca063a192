# =============================================================================
# test_ptp_top_counter_reads.py : counter read and clear cycles at their boundary
# =============================================================================

import itertools

import cocotb

from ptp_env import (AXIL_AR, AXIL_AW, AXIL_B, AXIL_R, AXIL_W, MISC_STEP, STREAM_TX_IN_READY,
                     STREAM_TX_OUT_READY, bring_up, finish, run_seed, window_pattern)
from sps_ptp_model import frames as f
from sps_ptp_model import parser as p
from sps_ptp_model import ports as pc
from sps_ptp_model import regs as r

PARENT_ID   = 0x0011_22FF_FE00_0001
PARENT_PORT = 3
OWN_ID      = 0x0011_22FF_FE00_0002
OWN_PORT    = 1
SLAVE       = 0

# First read cycle R that includes an event, from its reference cycle
TAP_READ        = 6
OUTPUT_READ     = 6
RESET_DROP_READ = 4
MATCH_READ      = 5
NO_SYNC_READ    = 10
SAMPLE_READ     = 12
MATCHER_DELAY   = 4

SETTLE   = 40
SEQUENCE = itertools.count(1)


# =============================================================================
# Accesses in a chosen cycle
# =============================================================================

class Access:
    """AXI4-Lite reads and writes driven on the pins, cycle by cycle."""

    def __init__(self, env):
        self.env = env
        self.read_latency = None
        self.write_latency = None

    async def calibrate(self):
        cycle = self.env.cycle + 2
        self.read_latency = (await self.read(r.ID, cycle))[0] - cycle
        cycle = self.env.cycle + 2
        self.write_latency = await self.write(r.IRQ_MASK, 0, cycle) - cycle

    async def present(self, cycle, values, valids):
        """Drive the s_axil inputs in cycle and drop each valid after its handshake."""
        env = self.env
        await env.wait_cycle(cycle)
        for name, value in values.items():
            getattr(env.dut, f"s_axil_{name}_i").value = value
        while valids:
            await env.wait_cycle(env.cycle + 1)
            word = env.trace.axil[env.cycle - 1]
            for position in [position for position in valids if word >> position & 3 == 3]:
                getattr(env.dut, f"s_axil_{valids.pop(position)}_i").value = 0

    async def read(self, address, cycle):
        """Present a read in cycle; return R, the cycle in which rvalid rises, and the data."""
        env, trace = self.env, self.env.trace
        count = len(trace.read_data)
        await self.present(cycle, {"araddr": address, "arprot": 0, "arvalid": 1}, {AXIL_AR: "arvalid"})
        while len(trace.read_data) == count:
            await env.wait_cycle(env.cycle + 1)
        issued, _, taken, data, resp = trace.read_data[count]
        rise = next(c for c in range(issued, taken + 1) if trace.axil[c] >> AXIL_R & 1)
        assert resp == r.OKAY and not trace.axil[rise - 1] >> AXIL_R & 1

        # The master's response sink queues this beat at the next edge. Drop it
        # there, or the master hands it to its own next read.
        await env.wait_cycle(taken + 2)
        env.axil.read_if.r_channel.clear()
        return rise, data

    async def write(self, address, value, cycle):
        """Present a write in cycle; return its command cycle, in which bvalid rises."""
        env, trace = self.env, self.env.trace
        count = len(trace.write_resps)
        values = {"awaddr": address, "awprot": 0, "wdata": value, "wstrb": 0xF, "awvalid": 1, "wvalid": 1}
        await self.present(cycle, values, {AXIL_AW: "awvalid", AXIL_W: "wvalid"})
        while len(trace.write_resps) == count:
            await env.wait_cycle(env.cycle + 1)
        command, resp = trace.write_resps[count]
        assert resp == r.OKAY and not trace.axil[command - 1] >> AXIL_B & 1

        # Dropped in the background, so that commands can follow every few cycles
        async def drop():
            await env.wait_cycle(command + 2)
            env.axil.write_if.b_channel.clear()
        cocotb.start_soon(drop())
        return command

    async def read_at(self, address, rise):
        seen, data = await self.read(address, rise - self.read_latency)
        assert seen == rise, f"read of {address:#06x} rose in cycle {seen}, aimed at {rise}"
        return data

    async def write_at(self, address, value, command):
        seen = await self.write(address, value, command - self.write_latency)
        assert seen == command, f"write of {address:#06x} had command cycle {seen}, aimed at {command}"


# =============================================================================
# Trace queries
# =============================================================================

async def first_cycle(env, since, test):
    """First cycle from since that passes test, returned as soon as the trace holds it."""
    cycle = since
    while True:
        while env.cycle <= cycle:
            await env.wait_cycle(env.cycle + 1)
        if test(cycle):
            return cycle
        cycle += 1


def last_beat(env, stream, port):
    """Test for a cycle in which the last beat of a frame is taken on stream rx, tx_in or tx_out."""
    trace = env.trace
    ready = {"rx": None, "tx_in": STREAM_TX_IN_READY, "tx_out": STREAM_TX_OUT_READY}[stream]

    def test(cycle):
        beat = getattr(trace, stream).get(cycle, {}).get(port)
        return bool(beat and beat.last and (ready is None or trace.bit(cycle, ready + port)))
    return test


def epochs(env):
    """E(c) modulo 16 from ptp_step_o, which is high in the first cycle of each new epoch."""
    steps = (misc >> MISC_STEP & 1 for misc in env.trace.misc)
    return [total % 16 for total in itertools.accumulate(steps)]


# =============================================================================
# Stimulus
# =============================================================================

def from_parent(msg_type, **fields):
    fields.setdefault("seq_id", next(SEQUENCE))
    return f.ptp_frame(msg_type, p.ETHERNET, clock_identity=PARENT_ID, port_number=PARENT_PORT, **fields)


def delay_req(seq_id):
    return f.ptp_frame(p.DELAY_REQ, p.ETHERNET, seq_id=seq_id, clock_identity=OWN_ID, port_number=OWN_PORT)


async def start(dut, seed, matcher=False):
    env = await bring_up(dut, run_seed(seed))
    if matcher:
        for address, value in ((r.SLAVE_PORT, SLAVE), (r.PARENT_ID_HI, PARENT_ID >> 32),
                               (r.PARENT_ID_LO, PARENT_ID & 0xFFFF_FFFF), (r.PARENT_PORT, PARENT_PORT),
                               (r.OWN_ID_HI, OWN_ID >> 32), (r.OWN_ID_LO, OWN_ID & 0xFFFF_FFFF),
                               (r.OWN_PORT, OWN_PORT)):
            await env.registers.set(address, value)
        await env.registers.clock_value(0, 100)
    access = Access(env)
    await access.calibrate()
    return env, access


async def receive(env, frame, port=SLAVE):
    """One frame on a receive tap; returns the cycle of its last beat."""
    first = env.cycle + 4
    await env.inject([(first, "rx", port, frame, False)])
    return await first_cycle(env, first, last_beat(env, "rx", port))


async def stale_pair(env, access):
    """A STEP, then a Sync and a Delay_Req that reach the matcher together in its stale window."""
    command = env.cycle + 12
    writer = cocotb.start_soon(access.write_at(r.CLOCK_CMD, r.CMD_STEP, command))
    await env.inject([(command - 1, "tx", SLAVE, delay_req(next(SEQUENCE)), False),
                      (command + 1, "rx", SLAVE, from_parent(p.SYNC, body_ns=100), False)])
    last = await first_cycle(env, command - 4, last_beat(env, "rx", SLAVE))
    output = await first_cycle(env, command - 4, last_beat(env, "tx_out", SLAVE))
    await writer
    assert last == output, f"Sync ends in cycle {last}, Delay_Req leaves in cycle {output}"

    # The epoch of the matcher cycle is known one cycle later, still ahead of the reads
    arrival = last + MATCHER_DELAY
    await env.wait_cycle(arrival + 1)
    epoch = epochs(env)
    assert epoch[last] != epoch[arrival], f"pair ending in cycle {last} is not stale"
    return arrival


# =============================================================================
# Boundary checks
# =============================================================================

async def settled(env, address):
    """Count once the events have settled. The wait after the read keeps the next
    trial's events out of the scoreboard's window for this read."""
    await env.cycles(SETTLE)
    value = await env.registers.get(address)
    await env.cycles(SETTLE)
    return value


async def read_boundary(env, access, label, address, stimulus, first, count=1, after_reset=False):
    """Two events, one read each: R = reference + first - 1 misses the event, R = reference + first sees it."""
    for offset, expected in ((first - 1, 0), (first, count)):
        before = 0 if after_reset else await env.registers.get(address)
        reference = await stimulus()
        seen = await access.read_at(address, reference + offset) - before
        final = await settled(env, address) - before
        env.dut._log.warning(f"{label}: R = reference + {offset} read +{seen}, final +{final}")
        assert final == count, f"{label}: counted {final}, expected {count}"
        assert seen == expected, f"{label}: read at R = reference + {offset} returned +{seen}, expected +{expected}"


async def clear_boundary(env, access, label, address, stimulus, first, count=1):
    """A clear with command cycle k keeps an event first read at k + 1 and erases one first read at k."""
    for offset, expected in ((first - 1, count), (first, 0)):
        reference = await stimulus()
        await access.write_at(address, 0, reference + offset)
        final = await settled(env, address)
        env.dut._log.warning(f"{label}: clear at k = reference + {offset} left {final}")
        assert final == expected, f"{label}: clear at k = reference + {offset} left {final}, expected {expected}"


# =============================================================================
# Testcases
# =============================================================================

@cocotb.test()
async def receive_tap_reads(dut):
    """RX_EVENT and RX_IGN_MAC_ERROR of a gapped frame from b + 6."""
    env, access = await start(dut, 81)
    frame = f.ptp_frame(p.DELAY_REQ, p.UDP_IPV4, pad_to=200)
    env.rx_source[1].set_pause_generator(itertools.cycle((False, True, True)))
    for counter, mac_error in ((pc.RX_EVENT, False), (pc.RX_IGN_MAC_ERROR, True)):
        async def gapped():
            first = env.cycle + 1
            await env.send_rx(1, frame, mac_error)
            last = await first_cycle(env, first, last_beat(env, "rx", 1))
            assert 1 not in env.trace.rx.get(last - 1, {}), f"no gap before the last beat in cycle {last}"
            return last
        await read_boundary(env, access, pc.PORT_COUNTER_NAMES[counter], r.port_counter(1, counter),
                            gapped, TAP_READ)
    env.rx_source[1].clear_pause_generator()
    await finish(env)


@cocotb.test()
async def transmit_path_reads(dut):
    """TX_EVENT from t + 6 with the output stalled, TX_RESET_DROP from c + 4."""
    env, access = await start(dut, 82)

    # Output stalled after the input has taken the last beat
    async def stalled():
        first = env.cycle + 4
        await env.wait_cycle(first - 1)
        env.set_ready(3, window_pattern(2, 4))
        await env.inject([(first, "tx", 3, f.ptp_frame(p.DELAY_REQ, p.UDP_IPV4, pad_to=150), False)])
        taken = await first_cycle(env, first, last_beat(env, "tx_in", 3))
        last = await first_cycle(env, taken, last_beat(env, "tx_out", 3))
        assert last > taken + 2, f"last beat taken at the input in {taken} and at the output in {last}"
        return last
    await read_boundary(env, access, "TX_EVENT", r.port_counter(3, pc.TX_EVENT), stalled, OUTPUT_READ)

    # Frame at the transmit input across a reset
    async def cut_by_reset():
        first = env.cycle + 4
        await env.inject([(first, "tx", 2, f.filler(600, 2), False)])
        await env.wait_cycle(first + 2)
        await env.reset(cycles=6)
        return await first_cycle(env, env.first_cycle_after_reset(), last_beat(env, "tx_in", 2))
    await read_boundary(env, access, "TX_RESET_DROP", r.port_counter(2, pc.TX_RESET_DROP), cut_by_reset,
                        RESET_DROP_READ, after_reset=True)
    await finish(env)


@cocotb.test()
async def matcher_reads(dut):
    """FOLLOW_UP_UNMATCHED from a + 5, DELAY_RESP_NO_SYNC from a + 10, SYNC_SAMPLES from a + 12."""
    env, access = await start(dut, 83, matcher=True)

    async def follow_up():
        return await receive(env, from_parent(p.FOLLOW_UP, body_ns=5)) + MATCHER_DELAY
    await read_boundary(env, access, "FOLLOW_UP_UNMATCHED", r.core_counter(r.FOLLOW_UP_UNMATCHED), follow_up,
                        MATCH_READ)

    # Before any sync sample, so that the matched Delay_Resp finds none
    async def delay_resp():
        seq_id = next(SEQUENCE)
        await env.send_tx(SLAVE, delay_req(seq_id))
        await env.wait_tx_drained()
        await env.cycles(20)
        frame = from_parent(p.DELAY_RESP, seq_id=seq_id, requesting=OWN_ID << 16 | OWN_PORT, body_ns=300)
        return await receive(env, frame) + MATCHER_DELAY
    await read_boundary(env, access, "DELAY_RESP_NO_SYNC", r.core_counter(r.DELAY_RESP_NO_SYNC), delay_resp,
                        NO_SYNC_READ)

    async def one_step_sync():
        return await receive(env, from_parent(p.SYNC, body_ns=100)) + MATCHER_DELAY
    await read_boundary(env, access, "SYNC_SAMPLES", r.core_counter(r.SYNC_SAMPLES), one_step_sync, SAMPLE_READ)
    await finish(env)


@cocotb.test()
async def stale_pair_reads(dut):
    """A stale Sync and a stale Delay_Req of one matcher cycle are both read from a + 5."""
    env, access = await start(dut, 84, matcher=True)
    await read_boundary(env, access, "STALE_EPOCH", r.core_counter(r.STALE_EPOCH),
                        lambda: stale_pair(env, access), MATCH_READ, count=2)
    await finish(env)


@cocotb.test()
async def stale_epoch_long_run(dut):
    """SET and STEP every 3 cycles under a stale Sync and Delay_Req in every cycle."""
    env, access = await start(dut, 85, matcher=True)
    address = r.core_counter(r.STALE_EPOCH)
    before = await env.registers.get(address)

    # Pairs run from two cycles before the first stale window to two after the last
    spacing, commands, pairs = 3, 9, 32
    first = env.cycle + 20

    async def queue(source, frames, cycle):
        await env.wait_cycle(cycle)
        for frame in frames:
            source.send_nowait(frame)
    requests = [delay_req(next(SEQUENCE)) for _ in range(pairs)]
    syncs = [from_parent(p.SYNC, body_ns=100) for _ in range(pairs)]
    cocotb.start_soon(queue(env.tx_source[SLAVE], requests, first - 5))
    cocotb.start_soon(queue(env.rx_source[SLAVE], syncs, first - 3))
    issued = []
    for index in range(commands):
        command = r.CMD_STEP if index % 2 else r.CMD_SET
        issued.append(await access.write(r.CLOCK_CMD, command, first + spacing * index - access.write_latency))
    await finish(env)

    # Expected count from the trace. A one-beat frame is stamped in the cycle of its last beat.
    epoch = epochs(env)
    cycles = range(first - 10, env.trace.cycles)
    sync_ends = [cycle for cycle in cycles if last_beat(env, "rx", SLAVE)(cycle)]
    request_ends = [cycle for cycle in cycles if last_beat(env, "tx_out", SLAVE)(cycle)]
    assert [b - a for a, b in zip(issued, issued[1:])] == [spacing] * (commands - 1), f"command cycles {issued}"
    assert sync_ends == request_ends == list(range(sync_ends[0], sync_ends[0] + pairs)), "pairs not back to back"
    stale = [cycle for cycle in sync_ends if epoch[cycle] != epoch[cycle + MATCHER_DELAY]]
    longest = max(sum(1 for _ in group) for _, group in itertools.groupby(
        cycle - index for index, cycle in enumerate(stale)))
    dut._log.warning(f"command cycles {issued}, pairs in {sync_ends[0]}..{sync_ends[-1]}, "
                     f"{len(stale)} stale pairs, longest run {longest}")
    assert longest >= 20, f"longest run of stale pairs {longest}"

    seen = env.core_counts[r.STALE_EPOCH] - before
    model = env.scoreboard.segments[-1].core.read(address) - before
    assert seen == 2 * len(stale), f"STALE_EPOCH counted {seen}, {2 * len(stale)} stale messages"
    assert model == seen, f"model counted {model}, design {seen}"


@cocotb.test()
async def counter_clear_against_events(dut):
    """A clear with command cycle k erases events first read at k and keeps those read from k + 1."""
    env, access = await start(dut, 86, matcher=True)

    async def sync_on_tap():
        return await receive(env, f.ptp_frame(p.SYNC, p.ETHERNET), port=1)
    await clear_boundary(env, access, "RX_EVENT", r.port_counter(1, pc.RX_EVENT), sync_on_tap, TAP_READ)
    await clear_boundary(env, access, "STALE_EPOCH", r.core_counter(r.STALE_EPOCH),
                         lambda: stale_pair(env, access), MATCH_READ, count=2)
    await finish(env)
