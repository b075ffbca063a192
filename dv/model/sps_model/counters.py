# =============================================================================
# counters.py : statistics counters and their software numbering
# =============================================================================

from collections import defaultdict
from enum import IntEnum

COUNTER_MASK = (1 << 48) - 1


class Group(IntEnum):
    LEG = 0
    FLOW_LEG = 1
    FLOW = 2
    GLOBAL = 3


class Rx(IntEnum):
    FRAME = 0
    MAC_ERROR = 1
    NOT_IPV4 = 2
    OPTIONS = 3
    FRAGMENT = 4
    NOT_UDP = 5
    CHECKSUM = 6
    LENGTH = 7
    NOT_RTP = 8
    BUF_OVERFLOW = 9
    DESC_OVERFLOW = 10
    NOT_READY = 11
    LOOKUP_MISS = 12
    DISABLED = 13


class FlowLeg(IntEnum):
    RECEIVED = 0
    ACCEPTED = 1
    DUPLICATE = 2
    LATE = 3
    TOO_FAR = 4
    OVERRUN = 5
    STALE = 6
    LOST = 7
    OUT_OF_ORDER = 8


class Flow(IntEnum):
    RESYNC = 0
    TS_JUMP = 1
    SKIPPED = 2
    DISCARDED = 3
    FLUSHED = 4
    TX_PACKETS = 5
    TX_BYTES = 6
    OVERDUE = 7
    LATE_LAUNCH = 8


class Global(IntEnum):
    WRITE_ERROR = 0
    READ_ERROR = 1


GROUP_SIZES = {Group.LEG: 14, Group.FLOW_LEG: 9, Group.FLOW: 9, Group.GLOBAL: 2}


def cnt_sel(group, index, leg=0, flow=0):
    """CNT_SEL register value."""
    return (index & 0xF) | (leg & 1) << 8 | (flow & 0x1FF) << 16 | (int(group) & 3) << 28


class Counters:
    def __init__(self):
        self.values = defaultdict(int)

    @staticmethod
    def key(group, index, leg=0, flow=0):
        group = Group(group)
        if group == Group.LEG:
            return (group, int(index), leg, 0)
        if group == Group.FLOW_LEG:
            return (group, int(index), leg, flow)
        if group == Group.FLOW:
            return (group, int(index), 0, flow)
        return (group, int(index), 0, 0)

    def add(self, group, index, leg=0, flow=0, amount=1):
        key = self.key(group, index, leg, flow)
        self.values[key] = (self.values[key] + amount) & COUNTER_MASK

    def leg(self, index, leg, amount=1):
        self.add(Group.LEG, index, leg=leg, amount=amount)

    def flow_leg(self, index, flow, leg, amount=1):
        self.add(Group.FLOW_LEG, index, leg=leg, flow=flow, amount=amount)

    def flow(self, index, flow, amount=1):
        self.add(Group.FLOW, index, flow=flow, amount=amount)

    def glob(self, index, amount=1):
        self.add(Group.GLOBAL, index, amount=amount)

    def get(self, group, index, leg=0, flow=0):
        return self.values.get(self.key(group, index, leg, flow), 0)

    def clear(self, group, index, leg=0, flow=0):
        self.values.pop(self.key(group, index, leg, flow), None)

    def nonzero(self):
        return {key: value for key, value in self.values.items() if value}
