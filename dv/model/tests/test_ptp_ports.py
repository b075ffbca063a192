# =============================================================================
# test_ptp_ports.py : receive taps and transmit paths
# =============================================================================

import random

from sps_ptp_model import frames as f
from sps_ptp_model import parser as p
from sps_ptp_model import ports
from sps_ptp_model.clock import NOMINAL_INC_RESET, Clock, Tod, stamp
from sps_ptp_model.ports import Beat, PortConfig, RxPort, TxPort

FULL = PortConfig(rx_enable=True, tx_enable=True, ethernet=True, udp_ipv4=True, one_step=True)


def beats(frame, error=False):
    out = []
    for start in range(0, len(frame), 64):
        chunk = frame[start:start + 64]
        last = start + 64 >= len(frame)
        out.append(Beat(chunk + bytes(64 - len(chunk)), (1 << len(chunk)) - 1, int(last),
                        int(error and last)))
    return out


class Bench:
    """A transmit path driven as the port logic and the MAC would drive it."""

    def __init__(self, config=FULL, stall=0.0, seed=1):
        self.clock = Clock()
        self.port = TxPort(0)
        self.config = config
        self.random = random.Random(seed)
        self.stall = stall
        self.queue = []
        self.taken_in = []
        self.taken_out = []
        self.events = []
        self.offered = None

    def run(self, cycles):
        for _ in range(cycles):
            c = self.clock.cycle
            self.clock.begin_cycle(0)
            ready = self.random.random() >= self.stall
            if self.offered is None and self.queue:
                self.offered = self.queue.pop(0)
            shown = self.port.presented()
            in_ready = self.port.in_ready()
            if shown is not None and ready:
                self.taken_out.append((c, shown, self.clock.tod))
            offered = self.offered
            if offered is not None and in_ready:
                self.taken_in.append((c, offered))
                self.offered = None
            self.events += self.port.cycle(c, offered, ready, self.clock, lambda: self.config)
            self.clock.end_cycle()


def test_abort_beat_first_and_reset_drop():
    bench = Bench()
    bench.queue = beats(f.filler(200))[2:] + beats(f.filler(64, 1))
    bench.run(20)
    first_cycle, first, _ = bench.taken_out[0]
    assert first_cycle == 1 and first.last and first.user and first.keep == 1
    assert first.data == bytes(64)
    assert bench.taken_in[0][0] == 1
    assert [event.counters for event in bench.events] == [[ports.TX_RESET_DROP]]
    assert len(bench.taken_out) == 2


def test_latency_two_cycles_back_to_back():
    bench = Bench()
    bench.queue = beats(f.filler(64))
    bench.run(4)
    frames = [beat for frame in range(20) for beat in beats(f.filler(64, frame))]
    bench.queue = list(frames)
    bench.run(40)
    taken_in = bench.taken_in[1:]
    outputs = bench.taken_out[1:]
    assert len(outputs) == 20
    for (cycle_in, beat_in), (cycle_out, beat_out, _) in zip(taken_in, outputs):
        assert cycle_out == cycle_in + 2 and beat_out == beat_in


def test_order_and_stability_under_backpressure():
    bench = Bench(stall=0.4, seed=3)
    bench.queue = beats(f.filler(64))
    bench.run(10)
    frames = [beat for frame in range(30) for beat in beats(f.filler(64 + 37 * frame, frame))]
    bench.queue = list(frames)
    bench.run(600)
    assert [beat for _, beat, _ in bench.taken_out[1:]] == [beat for _, beat in bench.taken_in[1:]]
    assert not bench.port.errors


def test_one_step_sync_udp_inserts_time_and_clears_checksum():
    bench = Bench(config=PortConfig(tx_enable=True, udp_ipv4=True, one_step=True,
                                    tx_correction=(3 << 16) | 5))
    bench.queue = beats(f.filler(64))
    bench.run(6)
    for vlan in (None, 7):
        sync = f.ptp_frame(p.SYNC, vlan=vlan, seq_id=3, body_sec=0x1111, body_ns=0x2222)
        bench.queue = beats(sync)
        start = len(bench.taken_out)
        bench.run(8)
        out = bench.taken_out[start:]
        data = b"".join(beat.valid_bytes() for _, beat, _ in out)
        h = 18 if vlan else 14
        egress = stamp(out[0][2], (3 << 16) | 5)
        assert data[h + 26:h + 28] == b"\x00\x00"
        assert data[h + 62:h + 68] == egress.sec.to_bytes(6, "big")
        assert data[h + 68:h + 72] == egress.ns.to_bytes(4, "big")
        rest = bytearray(data)
        rest[h + 26:h + 28] = sync[h + 26:h + 28]
        rest[h + 62:h + 72] = sync[h + 62:h + 72]
        assert bytes(rest) == sync
    counted = [event for event in bench.events if ports.TX_ONE_STEP in event.counters]
    assert len(counted) == 2 and not any(event.record for event in counted)


def test_one_step_over_ethernet_passes_unchanged_with_a_record():
    bench = Bench(config=PortConfig(tx_enable=True, ethernet=True, one_step=True))
    bench.queue = beats(f.filler(64))
    bench.run(6)
    sync = f.ptp_frame(p.SYNC, p.ETHERNET, seq_id=9)
    bench.queue = beats(sync)
    bench.run(10)
    assert b"".join(beat.valid_bytes() for _, beat, _ in bench.taken_out[1:]) == sync
    event = bench.events[-1]
    assert event.counters == [ports.TX_EVENT, ports.TX_ONE_STEP_ETH] and event.record


def test_errored_transmit_frame_is_neither_counted_nor_recorded():
    bench = Bench()
    bench.queue = beats(f.filler(64))
    bench.run(6)
    bench.queue = beats(f.ptp_frame(p.DELAY_REQ), error=True)
    bench.run(10)
    assert [event for event in bench.events if event.counters != [ports.TX_RESET_DROP]] == []


def test_receive_tap_skips_to_first_tlast_and_stamps_first_beat():
    clock = Clock()
    tap = RxPort(0)
    config = PortConfig(rx_enable=True, udp_ipv4=True, rx_correction=(1 << 40) - (10 << 16))
    results = []
    schedule = beats(f.ptp_frame(p.SYNC)) + beats(f.ptp_frame(p.PDELAY_REQ, seq_id=4))
    for beat in schedule:
        clock.begin_cycle(0)
        first_tod = clock.tod
        event = tap.beat(clock.cycle, beat, clock, config)
        if event is not None:
            results.append((event, first_tod))
        clock.end_cycle()
    assert len(results) == 1
    event, _ = results[0]
    assert event.counters == [ports.RX_EVENT] and event.record and event.message.seq_id == 4
    first = Tod(0, (2 * NOMINAL_INC_RESET) >> 32, (2 * NOMINAL_INC_RESET) & 0xFFFF_FFFF)
    assert event.stamp == stamp(first, (1 << 40) - (10 << 16))
    assert event.cycle == 3 + ports.EVENT_DELAY
