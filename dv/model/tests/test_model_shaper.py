# =============================================================================
# test_shaper.py : regulator, EDD order and pacer of the shaper model
# =============================================================================

import random

from sps_model.fixed import RATE_FRAC, to_rate
from sps_model.params import FlowParams
from sps_model.shaper import FlowShaping, Packet, Shaper, ShaperTiming, conformance

ONE = 1 << RATE_FRAC


def shaping(rate_x, rate_t, tau, class_two=0, nominal=100):
    params = FlowParams(rate_x=to_rate(rate_x), rate_t=to_rate(rate_t), tau=tau,
                        nominal_len=nominal, class_two=class_two)
    return FlowShaping(class_two, params.rate_x, params.rate_t, tau, params.delta())


def run(shaper, releases, until):
    """releases: {time: [Packet, ...]}; packets wait in per-flow queues."""
    queues = {}
    for time in range(until):
        for packet in releases.get(time, []):
            queues.setdefault(packet.flow, []).append(packet)
        for flow, queue in queues.items():
            while queue and shaper.room(flow):
                shaper.release(queue.pop(0), time)
        shaper.step(time, time)
    return shaper.departures


def test_delta_uses_nominal_length():
    params = FlowParams(rate_x=to_rate(1.0), rate_t=to_rate(4.0), tau=1000, nominal_len=100)
    assert params.delta() == 400 - 100 + 1
    params.tau = 50
    assert params.delta() == 50
    params.rate_x = to_rate(5.0)
    assert params.delta() == 0


def test_first_packet_due_is_eligible_time_plus_delta():
    shaper = Shaper(4, ShaperTiming(lam=8))
    shaper.configure(0, shaping(1.0, 4.0, 1000))
    shaper.enable(0)
    departures = run(shaper, {10: [Packet(0, 100, 10)]}, 50)
    assert departures[0].entry == 10
    assert departures[0].due == 10 + shaper.flows[0].params.delta


def test_eligible_time_equal_to_arrival_gets_delta():
    # A late packet after an idle period enters at its release time, and
    # max(TDT - ET, delta) then falls back to delta.
    shaper = Shaper(4, ShaperTiming(lam=8))
    shaper.configure(0, shaping(1.0, 4.0, 100))
    shaper.enable(0)
    departures = run(shaper, {0: [Packet(0, 100, 0)], 5000: [Packet(0, 100, 5000)]}, 6000)
    second = departures[1]
    assert second.entry == 5000
    assert second.idd == shaper.flows[0].params.delta


def test_class_one_before_class_two():
    shaper = Shaper(4, ShaperTiming(lam=1), port_rate=to_rate(1.0))
    shaper.configure(0, shaping(1.0, 2.0, 1000, class_two=1))
    shaper.configure(1, shaping(1.0, 2.0, 1000, class_two=0))
    shaper.enable(0)
    shaper.enable(1)
    departures = run(shaper, {0: [Packet(0, 50, 0), Packet(1, 50, 0)]}, 300)
    assert [departure.flow for departure in departures[:2]] == [1, 0]


def test_equal_due_dates_leave_in_entry_order():
    shaper = Shaper(8, ShaperTiming(lam=1), port_rate=to_rate(1.0))
    for flow in range(3):
        shaper.configure(flow, shaping(1.0, 2.0, 1000))
        shaper.enable(flow)
    departures = run(shaper, {0: [Packet(2, 50, 0)], 1: [Packet(1, 50, 1)], 2: [Packet(0, 50, 2)]},
                     600)
    first = departures[0]
    assert first.flow == 2
    # Entries one unit apart with the same delta have distinct due dates, so
    # force equal keys through a second setup entering in one step.
    shaper = Shaper(8, ShaperTiming(lam=1), port_rate=to_rate(1.0))
    for flow in range(3):
        shaper.configure(flow, shaping(1.0, 2.0, 1000))
        shaper.enable(flow)
    departures = run(shaper, {0: [Packet(2, 50, 0), Packet(0, 50, 0), Packet(1, 50, 0)]}, 600)
    assert [departure.flow for departure in departures] == [0, 1, 2]


def test_random_flows_conform_at_departures():
    generator = random.Random(3)
    shaper = Shaper(8, ShaperTiming(lam=8), port_rate=to_rate(0.08), port_overhead=24)
    configs = {}
    for flow in range(6):
        rate_x = generator.uniform(0.1, 0.5)
        rate_t = rate_x * generator.uniform(1.0, 4.0)
        tau = generator.randint(0, 3000)
        configs[flow] = (to_rate(rate_x), to_rate(rate_t), tau)
        shaper.configure(flow, shaping(rate_x, rate_t, tau, class_two=flow % 2))
        shaper.enable(flow)
    releases = {}
    for flow in range(6):
        time = 0
        for _ in range(60):
            time += generator.randint(0, 300)
            releases.setdefault(time, []).append(Packet(flow, generator.randint(60, 1500), time))
    departures = run(shaper, releases, 60000)
    assert len(departures) == 360
    for flow, (rate_x, rate_t, tau) in configs.items():
        times = [(d.adt, d.packet.length) for d in departures if d.flow == flow]
        peak, sustained = conformance(times, rate_x, rate_t, tau)
        assert not peak and not sustained
        assert all(d.adt - d.entry >= 8 for d in departures)


def test_long_run_rate_of_a_lone_flow():
    # tau above the extraction granularity keeps the configured rate exactly.
    shaper = Shaper(2, ShaperTiming(lam=8, extract_interval=4), port_rate=to_rate(0.01))
    rate = to_rate(3.3)
    shaper.configure(0, FlowShaping(0, to_rate(1.0), rate, 50, 0))
    shaper.enable(0)
    releases = {0: [Packet(0, 100, 0) for _ in range(200)]}
    departures = run(shaper, releases, 80000)
    span = departures[-1].adt - departures[0].adt
    expected = (len(departures) - 1) * 100 * rate / ONE
    assert expected - 50 - 4 <= span <= expected + 4


def test_disable_discards_both_places_older_first():
    shaper = Shaper(2, ShaperTiming(lam=8))
    shaper.configure(0, shaping(1.0, 4.0, 10))
    shaper.enable(0)
    shaper.release(Packet(0, 100, 0), 0)
    shaper.step(0, 0)
    shaper.release(Packet(0, 100, 1), 1)
    shaper.release(Packet(0, 100, 2), 2)
    assert not shaper.room(0)
    dropped = shaper.disable(0)
    assert [packet.release for packet in dropped] == [1, 2]
    departures = run(shaper, {}, 100)
    assert len(departures) == 1
    assert not shaper.holding(0)


def test_two_places_enter_in_release_order():
    # The second place fills while the first packet waits for G, and it
    # enters only after the older packet has departed.
    shaper = Shaper(2, ShaperTiming(lam=8), port_rate=to_rate(0.01))
    shaper.configure(0, shaping(1.0, 4.0, 0))
    shaper.enable(0)
    for release in range(3):
        assert shaper.room(0)
        shaper.release(Packet(0, 100, 0, tag=release), 0)
        if release == 0:
            shaper.step(0, 0)
    assert not shaper.room(0)
    departures = run(shaper, {}, 2000)
    assert [departure.packet.tag for departure in departures] == [0, 1, 2]
    for earlier, later in zip(departures, departures[1:]):
        assert later.entry >= earlier.adt
        assert later.adt - earlier.adt >= 400 - 8
