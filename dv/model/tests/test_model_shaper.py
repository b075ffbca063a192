# =============================================================================
# test_shaper.py : regulator, EDD order and pacer of the shaper model
# =============================================================================

import random

from sps_model.fixed import RATE_FRAC, to_rate
from sps_model.params import FlowParams
from sps_model.shaper import FlowShaping, Packet, Shaper, ShaperTiming, conformance
from sps_model.shaper_cycle import CMD_ENABLE, Command, Inputs, Release, ShaperCycle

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
        assert all(d.adt - d.entry >= 8 for d in departures if d.register is None)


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


# =============================================================================
# Bypass registers of the cycle model
# =============================================================================

RELEASE_CYCLE = 20
FIRST_TEST = RELEASE_CYCLE + 10


def edd_flow(tau):
    """First packets of 1,000-byte frames get due = ET + tau."""
    return FlowParams(rate_x=to_rate(1.0), rate_t=to_rate(100.0), tau=tau, nominal_len=1000)


def cycle_run(flows, releases, ready=lambda cycle: True, port=(0, 0), cycles=120):
    """Releases {cycle: (flow, datagram length)}; now advances 2 ns per cycle."""
    model = ShaperCycle(flows=64)
    script = {}
    for index, (flow, params) in enumerate(flows.items()):
        script[index] = {"param": (flow, params)}
        script.setdefault(len(flows) + index, {})["release"] = Command(flow, CMD_ENABLE)
    sequence = {}
    for cycle, (flow, length) in releases.items():
        seq = sequence.get(flow, 0)
        sequence[flow] = seq + 1
        script.setdefault(cycle, {})["release"] = Release(flow, seq, flow, length, 0)
    for cycle in range(cycles):
        model.step(Inputs(now=1000 + 2 * cycle, depart_ready=int(ready(cycle)),
                          port_rate=port[0], port_overhead=port[1], **script.get(cycle, {})))
    return model


def extractions(model):
    return [(d.flow, d.extract_cycle - FIRST_TEST) for d in model.departures]


def in_turn(*flows):
    return {RELEASE_CYCLE + index: (flow, 986) for index, flow in enumerate(flows)}


def test_cycle_new_root_does_not_stop_extraction():
    # Flows 0 and 1 take the registers and flow 2 the queue. The cycle that
    # shows flow 2 at the root extracts flow 1, which comes first.
    flows = {0: edd_flow(500), 1: edd_flow(100), 2: edd_flow(900)}
    model = cycle_run(flows, in_turn(0, 1, 2), ready=lambda cycle: cycle >= FIRST_TEST + 12)
    assert [entry.register for entry in model.entries] == [0, 1, None]
    assert model.entries[2].shown == FIRST_TEST + 12
    assert extractions(model) == [(1, 12), (0, 16), (2, 20)]


def test_cycle_held_register_is_no_candidate():
    # Flow 0 leaves first and its second packet enters register 0 four cycles
    # later, held until now reaches G + lambda = ADT + 26. It comes first in
    # key order but lets the root (flow 2) and register 1 (flow 1) go.
    flows = {0: FlowParams(rate_x=to_rate(26 / 1024), rate_t=to_rate(100 / 1024), tau=100000,
                           nominal_len=1024),
             1: edd_flow(6000), 2: edd_flow(5000)}
    releases = {RELEASE_CYCLE: (0, 1010), RELEASE_CYCLE + 1: (0, 1010),
                RELEASE_CYCLE + 2: (1, 986), RELEASE_CYCLE + 3: (2, 986)}
    ready_from = FIRST_TEST + 30

    def ready(cycle):
        return ready_from <= cycle <= ready_from + 2 or cycle >= ready_from + 6

    model = cycle_run(flows, releases, ready)
    held = model.entries[-1]
    first = model.departures[0]
    assert (held.flow, held.register, held.path) == (0, 0, "feedback")
    assert held.hold == first.adt + 26
    assert held.due < min(entry.due for entry in model.entries[1:3])
    assert extractions(model) == [(0, 30), (2, 36), (1, 40), (0, 44)]


def test_cycle_register_waits_for_queue_entry():
    # Flow 3 enters register 0, freed in its own entry cycle, one cycle after
    # flow 2 entered the queue (q = 2). It comes first but waits for q + 11.
    flows = {0: edd_flow(1000), 1: edd_flow(3000), 2: edd_flow(2000), 3: edd_flow(500)}
    model = cycle_run(flows, in_turn(0, 1, 2, 3), ready=lambda cycle: cycle >= FIRST_TEST + 3)
    assert [entry.register for entry in model.entries] == [0, 1, None, 0]
    assert model.entries[3].after_queue == FIRST_TEST + 13
    assert extractions(model) == [(0, 3), (1, 7), (3, 13), (2, 17)]


def test_cycle_register_entry_guard_after_pop():
    # Flow 2 is popped in cycle 24, so the root is hidden in 27 and flow 3 is
    # shown again in 28. Flow 4 entered register 0 in 26, so 28 extracts
    # nothing although flow 4 is a candidate and comes first.
    flows = {0: edd_flow(1000), 1: edd_flow(6000), 2: edd_flow(2000), 3: edd_flow(3000),
             4: edd_flow(500)}
    releases = in_turn(0, 1, 2, 3)
    releases[RELEASE_CYCLE + 26] = (4, 986)
    model = cycle_run(flows, releases, ready=lambda cycle: cycle >= FIRST_TEST + 20)
    assert model.entries[4].cycle == FIRST_TEST + 26 and model.entries[4].register == 0
    assert extractions(model) == [(0, 20), (2, 24), (4, 29), (3, 33), (1, 37)]


def test_cycle_register_entry_guard_new_root():
    # Flow 2 is shown in 12 and flow 3, due earlier, in 13. Flow 4 entered
    # register 0 in 11, so 13 extracts nothing, although flow 1 in register 1
    # is a candidate that comes first and flow 4 is none before q + 11 = 14.
    flows = {0: edd_flow(1000), 1: edd_flow(2000), 2: edd_flow(4000), 3: edd_flow(3000),
             4: edd_flow(500)}
    releases = in_turn(0, 1, 2, 3)
    releases[RELEASE_CYCLE + 11] = (4, 986)
    model = cycle_run(flows, releases, ready=lambda cycle: cycle >= FIRST_TEST + 9)
    assert model.entries[4].cycle == FIRST_TEST + 11 and model.entries[4].register == 0
    assert extractions(model) == [(0, 9), (4, 14), (1, 18), (3, 22), (2, 26)]


def test_cycle_hold_ends_with_now_of_the_cycle():
    # A buffered pair of 128-byte frames, G + lambda = ADT + 11 or ADT + 12.
    # now of the sixth cycle after the first extraction is ADT + 12.
    for peak in (21 / 256, 24 / 256):
        flows = {5: FlowParams(rate_x=to_rate(peak), rate_t=to_rate(48 / 256), tau=100000,
                               nominal_len=128)}
        releases = {RELEASE_CYCLE: (5, 114), RELEASE_CYCLE + 1: (5, 114)}
        model = cycle_run(flows, releases, ready=lambda cycle: cycle >= FIRST_TEST + 20,
                          port=(to_rate(0.08), 24))
        first, second = model.departures
        assert second.entry.register == 0 and second.entry.path == "feedback"
        assert second.entry.hold == first.adt + (11 if peak < 0.09 else 12)
        assert second.extract_cycle - first.extract_cycle == 6


def test_held_register_lets_others_go_in_the_event_model():
    # Flow 0's second packet enters register 1 at G = 43 and is held until
    # G + lam = 51. The pacer opens at 44, and flow 1, due later, leaves then.
    shaper = Shaper(4, ShaperTiming(lam=8), port_rate=to_rate(7 / 16))
    shaper.configure(0, FlowShaping(0, to_rate(0.5), to_rate(1.0), 100000, 51))
    shaper.configure(1, FlowShaping(0, to_rate(0.01), to_rate(1.0), 5000, 5000))
    shaper.enable(0)
    shaper.enable(1)
    shaper.release(Packet(0, 100, 0, tag="first"), 0)
    shaper.release(Packet(0, 100, 0, tag="second"), 0)
    departures = run(shaper, {30: [Packet(1, 100, 30)]}, 200)
    assert [(d.flow, d.adt) for d in departures] == [(0, 1), (1, 44), (0, 88)]
    assert departures[2].register == 1 and departures[2].due < departures[1].due
