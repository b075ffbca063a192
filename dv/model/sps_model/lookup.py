# =============================================================================
# lookup.py : cuckoo flow table, H3 hashes and placement helper
# =============================================================================

from collections import deque
from dataclasses import dataclass

from .params import LK_DEPTH, LK_STAGE_DEPTH, LK_WAYS

KEY_BITS = 49
INDEX_BITS = 10


def load_rows():
    """H3 rows of the four ways, row[way][bit] for key bit 0..48."""
    import sps_h3_table as table

    for name in ("H3_ROWS", "ROWS", "H3", "rows"):
        rows = getattr(table, name, None)
        if rows is not None:
            return [list(way_rows) for way_rows in rows]
    raise ImportError("sps_h3_table holds no row table")


def h3_index(key, way_rows):
    index = 0
    for bit in range(KEY_BITS):
        if key >> bit & 1:
            index ^= way_rows[bit]
    return index & (LK_DEPTH - 1)


@dataclass
class Entry:
    valid: bool = False
    key: int = 0
    flow: int = 0


@dataclass(frozen=True)
class StageWrite:
    way: int
    index: int
    valid: int
    key: int
    flow: int

    @property
    def entry_reg(self):
        """LK_ENTRY register value."""
        return (self.index & 0x3FF) | (self.way & 3) << 12 | (self.valid & 1) << 16 | (self.flow & 0x1FF) << 20

    @property
    def key_ip(self):
        return (self.key >> 16) & 0xFFFFFFFF

    @property
    def key_port(self):
        return (self.key & 0xFFFF) | (self.key >> 48 & 1) << 16


class FlowTable:
    def __init__(self, rows=None):
        self.rows = rows if rows is not None else load_rows()
        self.ways = [[Entry() for _ in range(LK_DEPTH)] for _ in range(LK_WAYS)]

    def indexes(self, key):
        return [h3_index(key, self.rows[way]) for way in range(LK_WAYS)]

    def lookup(self, key):
        """Flow of the lowest matching way, or None on a miss."""
        for way, index in enumerate(self.indexes(key)):
            entry = self.ways[way][index]
            if entry.valid and entry.key == key:
                return entry.flow
        return None

    def commit(self, writes):
        for write in writes:
            self.ways[write.way][write.index] = Entry(bool(write.valid), write.key, write.flow)

    def find(self, key):
        for way, index in enumerate(self.indexes(key)):
            entry = self.ways[way][index]
            if entry.valid and entry.key == key:
                return way, index
        return None

    # =========================================================================
    # Software placement
    # =========================================================================

    def plan_insert(self, key, flow, max_moves=LK_STAGE_DEPTH - 1):
        """Stage writes that insert key, moving at most max_moves other keys.

        The writes are applied as one atomic batch, so their order is free.
        Returns None when no placement is found within the move budget.
        """
        start = [(way, index) for way, index in enumerate(self.indexes(key))]
        for way, index in start:
            if not self.ways[way][index].valid:
                return [StageWrite(way, index, 1, key, flow)]

        # Breadth-first search over displacement chains
        parent = {}
        queue = deque()
        for position in start:
            parent[position] = None
            queue.append((position, 0))
        while queue:
            (way, index), depth = queue.popleft()
            if depth >= max_moves:
                continue
            occupant = self.ways[way][index]
            for next_way, next_index in enumerate(self.indexes(occupant.key)):
                position = (next_way, next_index)
                if next_way == way or position in parent:
                    continue
                parent[position] = (way, index)
                if not self.ways[next_way][next_index].valid:
                    return self._chain(position, parent, key, flow)
                queue.append((position, depth + 1))
        return None

    def _chain(self, free_position, parent, key, flow):
        writes = []
        position = free_position
        while parent[position] is not None:
            source = parent[position]
            moved = self.ways[source[0]][source[1]]
            writes.append(StageWrite(position[0], position[1], 1, moved.key, moved.flow))
            position = source
        writes.append(StageWrite(position[0], position[1], 1, key, flow))
        return writes

    def plan_delete(self, key):
        location = self.find(key)
        if location is None:
            return []
        return [StageWrite(location[0], location[1], 0, 0, 0)]
