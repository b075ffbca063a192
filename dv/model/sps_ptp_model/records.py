# =============================================================================
# records.py : source queues, record queue and readout words
# =============================================================================

from collections import deque
from dataclasses import dataclass

SOURCE_QUEUE_DEPTH = 4
RECORD_QUEUE_DEPTH = 256
RECORD_WORDS = 8

SRC_RX = 0
SRC_TX = 1
SRC_EXT = 2


@dataclass(frozen=True)
class Record:
    source: int
    index: int
    msg_type: int
    domain: int
    seq_id: int
    source_port: int
    sec: int
    ns: int
    frac: int

    def words(self):
        return record_words(self)

    def key(self):
        return (self.source, self.index, self.msg_type, self.domain, self.seq_id, self.source_port,
                self.sec, self.ns, self.frac)


def record_words(record):
    """The eight readout words of a record, VALID set."""
    if record is None:
        return [0] * RECORD_WORDS
    return [
        1 << 31 | (record.source & 3) << 20 | (record.index & 7) << 16 | (record.domain & 0xFF) << 8
        | (record.msg_type & 0xF),
        (record.source_port & 0xFFFF) << 16 | (record.seq_id & 0xFFFF),
        record.source_port >> 48 & 0xFFFFFFFF,
        record.source_port >> 16 & 0xFFFFFFFF,
        record.sec >> 32 & 0xFFFF,
        record.sec & 0xFFFFFFFF,
        record.ns & 0x3FFFFFFF,
        record.frac & 0xFFFF,
    ]


def record_from_words(words):
    """Decode readout words; None for an empty answer."""
    if not words or not words[0] >> 31 & 1:
        return None
    head = words[0]
    source_port = words[2] << 48 | words[3] << 16 | words[1] >> 16
    return Record(source=head >> 20 & 3, index=head >> 16 & 7, msg_type=head & 0xF,
                  domain=head >> 8 & 0xFF, seq_id=words[1] & 0xFFFF, source_port=source_port,
                  sec=(words[4] & 0xFFFF) << 32 | words[5], ns=words[6] & 0x3FFFFFFF,
                  frac=words[7] & 0xFFFF)


def source_number(ports, source, index):
    """Sources are ordered rx 0..P-1, tx P..2P-1, external 2P and 2P+1."""
    return (0, ports, 2 * ports)[source] + index


# =============================================================================
# Queues
# =============================================================================

class Records:
    """Per-source queues of four, one move per cycle into the record queue.

    A record offered in cycle c enters its source queue at the end of c, if
    the queue holds fewer than four after that cycle's move, and can move in
    c + 1 at the earliest. The arbiter takes the first non-empty source after
    the one it served last, in source order.
    """

    def __init__(self, ports):
        self.ports = ports
        self.sources = 2 * ports + 2
        self.reset()

    def reset(self):
        self.queues = [deque() for _ in range(self.sources)]
        self.queue = deque()
        self.last = self.sources - 1
        self.latch = None
        self.peak = 0
        self.drops = [0] * self.sources
        self.moved = []

    def offer(self, source, record):
        """Offer a record; return True if it was taken."""
        queue = self.queues[source]
        if len(queue) >= SOURCE_QUEUE_DEPTH:
            self.drops[source] += 1
            return False
        queue.append(record)
        return True

    def move(self):
        """The arbiter's move of this cycle; return the source served or None."""
        if len(self.queue) >= RECORD_QUEUE_DEPTH:
            return None
        for offset in range(1, self.sources + 1):
            source = (self.last + offset) % self.sources
            if self.queues[source]:
                self.queue.append(self.queues[source].popleft())
                self.peak = max(self.peak, len(self.queue))
                self.last = source
                return source
        return None

    def pop(self):
        """A read of word 0: latch the head of the queue, or nothing."""
        self.latch = self.queue.popleft() if self.queue else None
        return self.latch

    def remove(self, record, skipped=()):
        """Take out a record that was read elsewhere, with the ones skipped before it."""
        for item in list(skipped) + [record]:
            for queue in [self.queue] + self.queues:
                if any(entry is item for entry in queue):
                    queue.remove(next(entry for entry in queue if entry is item))
                    break

    def word(self, index):
        return record_words(self.latch)[index]

    def level(self):
        return len(self.queue)

    def waiting(self):
        return sum(len(queue) for queue in self.queues)
