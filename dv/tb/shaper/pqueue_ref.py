# =============================================================================
# pqueue_ref.py : cycle model of the priority queue's visible minimum
# =============================================================================

from collections import deque

UPDATE_LATENCY = 9
POP_LATENCY = 4


class PqueueRef:
    """What sps_pqueue shows, cycle by cycle, from its accepted requests.

    An update accepted in cycle s shows from cycle s + UPDATE_LATENCY. A pop in
    cycle t removes the shown leaf, keeps min_valid_o low for the next
    POP_LATENCY - 1 cycles and cancels every update of that leaf accepted
    before t. In one cycle a pop comes before an update.
    """

    def __init__(self, key_w):
        self.key_w = key_w
        self.updates = deque()
        self.pops = deque()
        self.pop_times = {}
        self.last_pop = None
        self.shown = {}
        self.best = None
        self.dirty = False

    def update(self, cycle, leaf, set_, cls, key):
        self.updates.append((cycle, leaf, set_, cls, key))

    def pop(self, cycle, leaf):
        self.pops.append((cycle, leaf))
        self.pop_times.setdefault(leaf, deque()).append(cycle)
        self.last_pop = cycle

    def _cancelled(self, leaf, when, cycle):
        times = self.pop_times.get(leaf, ())
        return any(when < t <= cycle - POP_LATENCY for t in times)

    def _sort_key(self, item):
        leaf, (cls, key) = item
        span = 1 << self.key_w
        offset = (key - self.reference) % span
        if offset >= span // 2:
            offset -= span
        return (cls, offset, leaf)

    def advance(self, cycle):
        """Apply what becomes visible in cycle; call once per cycle in order."""
        while self.pops and self.pops[0][0] <= cycle - POP_LATENCY:
            _, leaf = self.pops.popleft()
            if self.shown.pop(leaf, None) is not None:
                self.dirty = True
        while self.updates and self.updates[0][0] <= cycle - UPDATE_LATENCY:
            when, leaf, set_, cls, key = self.updates.popleft()
            if self._cancelled(leaf, when, cycle):
                continue
            if set_:
                self.shown[leaf] = (cls, key)
            else:
                self.shown.pop(leaf, None)
            self.dirty = True
        for times in self.pop_times.values():
            while times and times[0] < cycle - 2 * UPDATE_LATENCY:
                times.popleft()

    def expected(self, cycle):
        """(valid, leaf, class, key) expected on the outputs in cycle."""
        if self.dirty:
            self.dirty = False
            self.best = None
            if self.shown:
                self.reference = next(iter(self.shown.values()))[1]
                leaf, (cls, key) = min(self.shown.items(), key=self._sort_key)
                self.best = (leaf, cls, key)
        if self.last_pop is not None and cycle - self.last_pop < POP_LATENCY:
            return (False, None, None, None)
        if self.best is None:
            return (False, None, None, None)
        return (True,) + self.best
