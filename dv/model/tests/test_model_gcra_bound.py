# =============================================================================
# test_gcra_bound.py : delay bound and admission in the reference setup
# =============================================================================

from fractions import Fraction

from sps_model.fixed import to_rate
from sps_model.gcra_bound import (Descriptor, admit, admissible, arrivals, delay_bound,
                                  jitter_source, run_slotted)
from sps_model.shaper import conformance

INPUT = (3, "86.2323", 1600)
OUTPUT = (20, "86.2323", 800)
RATIO = 0.99


def requests(count):
    return [Descriptor.of(*OUTPUT, class_two=index % 2) for index in range(count)]


ADMITTED = []


def admitted_set():
    if not ADMITTED:
        ADMITTED.extend(admit(requests(40)))
    return list(ADMITTED)


def test_delta_of_output_descriptor():
    assert requests(1)[0].delta == 67


def test_policy_two_admits_a_prefix():
    admitted = admitted_set()
    assert 10 < len(admitted) < 40
    assert admissible(admitted)
    assert not admissible(admitted + [requests(len(admitted) + 1)[-1]])


def test_bound_grows_with_load():
    small = requests(6)
    large = requests(18)
    for target in small[:2]:
        assert delay_bound(small, target) <= delay_bound(large, target)


def test_class_one_bound_is_below_class_two():
    connections = requests(20)
    assert delay_bound(connections, connections[0]) < delay_bound(connections, connections[1])


def test_admitted_set_has_no_overdue_and_stays_within_bound():
    admitted = admitted_set()
    generator = jitter_source(7)
    cells = [arrivals(INPUT, 120, RATIO, generator, start=2000) for _ in admitted]
    departures = run_slotted(admitted, cells, 14000)
    assert len(departures) == sum(len(flow_cells) for flow_cells in cells)
    assert not [departure for departure in departures if departure.overdue]

    bounds = {}
    for departure in departures:
        target = admitted[departure.flow]
        y = Fraction(departure.idd)
        key = (target, y)
        if key not in bounds:
            bounds[key] = delay_bound(admitted, target, y)
        assert departure.adt - departure.entry <= bounds[key]
        assert departure.adt - departure.entry >= 1

    for flow, target in enumerate(admitted):
        times = [(departure.adt, 1) for departure in departures if departure.flow == flow]
        peak, sustained = conformance(times, to_rate(float(target.x)), to_rate(float(target.t)),
                                      int(target.tau))
        assert not peak and not sustained


def test_class_one_waits_less():
    admitted = admitted_set()
    generator = jitter_source(11)
    cells = [arrivals(INPUT, 80, RATIO, generator, start=2000) for _ in admitted]
    departures = run_slotted(admitted, cells, 10000)
    worst = {0: 0, 1: 0}
    for departure in departures:
        klass = admitted[departure.flow].class_two
        worst[klass] = max(worst[klass], departure.adt - departure.entry)
    assert worst[0] < worst[1]
