# =============================================================================
# monitor.py : packet memory ownership and ordering monitor
# =============================================================================

from collections import defaultdict

SLOT_BYTES = 2048
NUM_SLOTS = 16384
OKAY = 0
EXOKAY = 1


class MemoryMonitor:
    """Checks every packet memory burst against the rings that software wrote.

    A slot may be read only after a write of it has completed with OKAY or
    EXOKAY since its previous read, and may not be written while a read of it
    is outstanding. Every access must fall in the ring of a flow whose
    parameters are live, and a write must fall in the ring of a flow that its
    datagram's key was committed to.
    """

    def __init__(self):
        self.errors = []
        self.reported = 0
        self.buf_base = 0
        self.rings = {}
        self.key_flows = defaultdict(set)
        self.checked_writes = 0
        self.checked_reads = 0
        self.clear()

    def clear(self):
        self.fresh = set()
        self.writing = defaultdict(int)
        self.reading = defaultdict(int)
        self.read_owner = {}
        self.write_owner = {}

    def reset(self):
        """The block and the packet memory abandon every transfer in reset."""
        self.clear()
        self.buf_base = 0
        self.rings = {}
        self.key_flows = defaultdict(set)

    # =========================================================================
    # Software view
    # =========================================================================

    def set_base(self, base):
        self.buf_base = base

    def set_ring(self, flow, base, size):
        self.rings[flow] = range(base, base + size)

    def note_keys(self, writes):
        for write in writes:
            if write.valid:
                self.key_flows[(write.key_ip, write.key_port & 0xFFFF)].add(write.flow)

    def owners(self, slot):
        return [flow for flow, ring in self.rings.items() if slot in ring]

    # =========================================================================
    # Bursts
    # =========================================================================

    def slot_of(self, cycle, channel, address):
        offset = address - self.buf_base
        if offset % SLOT_BYTES or not 0 <= offset < NUM_SLOTS * SLOT_BYTES:
            self.error(cycle, f"{channel} address {address:#x} is not a slot start")
            return None
        return offset // SLOT_BYTES

    def write_issued(self, cycle, address):
        slot = self.slot_of(cycle, "write", address)
        if slot is None:
            return
        if self.reading[slot]:
            self.error(cycle, f"write of slot {slot} issued while a read of it is outstanding")
        if not self.owners(slot):
            self.error(cycle, f"write of slot {slot}, which is in no flow's ring")
        self.writing[slot] += 1

    def write_data(self, cycle, address, data):
        """All beats of a write are in, so the datagram names its key."""
        slot = self.slot_of(cycle, "write", address)
        if slot is None or len(data) < 24:
            return
        key = (int.from_bytes(data[16:20], "big"), int.from_bytes(data[22:24], "big"))
        flows = self.key_flows.get(key, set())
        if not flows:
            self.error(cycle, f"slot {slot} written with a datagram of no committed key")
            return
        owners = [flow for flow in flows if slot in self.rings.get(flow, ())]
        if not owners:
            self.error(cycle, f"slot {slot} written for flow {sorted(flows)}, outside its ring")
            return
        self.write_owner[slot] = owners[0]
        self.checked_writes += 1

    def write_done(self, cycle, address, resp):
        slot = self.slot_of(cycle, "write", address)
        if slot is None:
            return
        self.writing[slot] -= 1
        if resp in (OKAY, EXOKAY):
            self.fresh.add(slot)
        else:
            self.fresh.discard(slot)

    def read_issued(self, cycle, address):
        slot = self.slot_of(cycle, "read", address)
        if slot is None:
            return
        if slot not in self.fresh:
            self.error(cycle, f"slot {slot} read without a completed write since its last read")
        if self.writing[slot]:
            self.error(cycle, f"slot {slot} read while a write of it is outstanding")
        owner = self.write_owner.get(slot)
        if owner is not None and slot not in self.rings.get(owner, ()):
            self.error(cycle, f"slot {slot} read for flow {owner}, whose ring no longer holds it")
        elif not self.owners(slot):
            self.error(cycle, f"read of slot {slot}, which is in no flow's ring")
        self.fresh.discard(slot)
        self.reading[slot] += 1
        self.checked_reads += 1

    def read_done(self, cycle, address):
        slot = self.slot_of(cycle, "read", address)
        if slot is not None:
            self.reading[slot] -= 1

    # =========================================================================
    # Reporting
    # =========================================================================

    def error(self, cycle, text):
        self.errors.append(f"cycle {cycle}: {text}")

    def new_errors(self):
        fresh = self.errors[self.reported:]
        self.reported = len(self.errors)
        return fresh
