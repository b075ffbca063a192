# =============================================================================
# regs.py : register map, access rules, counters and interrupt
# =============================================================================

from dataclasses import dataclass

OKAY = 0
SLVERR = 2

# Reset release: the core leaves reset at the third rising edge with rst_ni high
RESET_RELEASE_EDGES = 3

# =============================================================================
# Addresses
# =============================================================================

ID = 0x000
VERSION = 0x004
CONFIG = 0x008
IRQ_STATUS = 0x010
IRQ_MASK = 0x014

CLOCK_CMD = 0x020
CLOCK_SEC_HI = 0x024
CLOCK_SEC_LO = 0x028
CLOCK_NS = 0x02C
CLOCK_FRAC = 0x030
NOMINAL_INC_HI = 0x034
NOMINAL_INC_LO = 0x038
FREQ = 0x03C
FREQ_MAX = 0x040
EPOCH = 0x044
SNAP_SEC_HI = 0x048
SNAP_SEC_LO = 0x04C
SNAP_NS = 0x050
SNAP_FRAC = 0x054
SNAP_SYS_HI = 0x058
SNAP_SYS_MID = 0x05C
SNAP_SYS_FRAC = 0x060
PPS_WIDTH = 0x070

PEROUT_CTRL = 0x080
PEROUT_SEC_HI = 0x084
PEROUT_SEC_LO = 0x088
PEROUT_NS = 0x08C
PEROUT_PERIOD_NS = 0x090
PEROUT_PERIOD_FRAC = 0x094
PEROUT_WIDTH = 0x098
EXT_CTRL = 0x0A0
EXT_CORR_LO = (0x0A4, 0x0AC)
EXT_CORR_HI = (0x0A8, 0x0B0)

PORT_BASE = 0x100
PORT_STRIDE = 0x20
PORT_CTRL = 0x00
PORT_RX_CORR_LO = 0x04
PORT_RX_CORR_HI = 0x08
PORT_TX_CORR_LO = 0x0C
PORT_TX_CORR_HI = 0x10

SERVO_CTRL = 0x200
SLAVE_PORT = 0x204
DOMAIN = 0x208
PARENT_ID_HI = 0x20C
PARENT_ID_LO = 0x210
PARENT_PORT = 0x214
OWN_ID_HI = 0x218
OWN_ID_LO = 0x21C
OWN_PORT = 0x220
SERVO_KP = 0x224
SERVO_KI = 0x228
SERVO_SHIFT = 0x22C
STEP_THRESHOLD = 0x230
LOCK_THRESHOLD = 0x234
UNLOCK_THRESHOLD = 0x238
OUTLIER_THRESHOLD = 0x23C
LOCK_COUNT = 0x240
HOLDOVER_TIMEOUT = 0x244
INITIAL_DELAY = 0x248
SERVO_STATUS = 0x260
SERVO_OFFSET_HI = 0x264
SERVO_OFFSET_LO = 0x268
SERVO_DELAY_HI = 0x26C
SERVO_DELAY_LO = 0x270
SERVO_FREQ = 0x274
SERVO_INTEGRAL = 0x278

RECORD_WORD0 = 0x300
RECORD_STATUS = 0x320
RECORD_WORDS = 8
RECORD_QUEUE_DEPTH = 256

COUNTER_BASE = 0x400
PORT_COUNTER_STRIDE = 0x40
PORT_COUNTERS = 13
CORE_COUNTER_BASE = 0x600
CORE_COUNTERS = 20
COUNTER_MAX = 0xFFFF_FFFF

# Core counter indices
EXT0_RECORD_DROP = 0
EXT1_RECORD_DROP = 1
SYNC_REPLACED = 2
FOLLOW_UP_UNMATCHED = 3
DELAY_RESP_UNMATCHED = 4
DELAY_RESP_NO_SYNC = 5
STALE_EPOCH = 6
SYNC_SAMPLES = 7
DELAY_SAMPLES = 8
SERVO_SAMPLES = 9
SAMPLE_REPLACED = 10
DELAY_OUTLIER = 11
DELAY_NEGATIVE = 12
FAR_SAMPLES = 13
SERVO_STEPS = 14
RESULT_STALE = 15
STEP_OVERRIDDEN = 16
SW_STEPS = 17
SAMPLE_STALE = 18
BAD_ORIGIN = 19

MATCH_COUNTERS = {
    "sync_replaced": SYNC_REPLACED,
    "follow_up_unmatched": FOLLOW_UP_UNMATCHED,
    "delay_resp_unmatched": DELAY_RESP_UNMATCHED,
    "delay_resp_no_sync": DELAY_RESP_NO_SYNC,
    "stale_epoch": STALE_EPOCH,
    "sync_sample": SYNC_SAMPLES,
    "delay_sample": DELAY_SAMPLES,
    "bad_origin": BAD_ORIGIN,
}

# Interrupt status bits
IRQ_SERVO_STATE = 0
IRQ_SERVO_STEP = 1
IRQ_SERVO_UNLOCK = 2
IRQ_RECORD_DROP = 3
IRQ_RECORD_READY = 4
IRQ_PEROUT_FIRED = 5
IRQ_PEROUT_DISARMED = 6
IRQ_EXT_EVENT = 7
IRQ_BITS = 8

# Clock commands
CMD_SET = 0
CMD_STEP = 1
CMD_FREQ = 2
CMD_SNAPSHOT = 3

PEROUT_ARM = 1
PEROUT_DISARM = 2

# PORT_CTRL fields
RX_ENABLE = 1 << 0
TX_ENABLE = 1 << 1
ETHERNET = 1 << 2
UDP_IPV4 = 1 << 3
ONE_STEP = 1 << 4

SERVO_ENABLE = 1 << 0

NS_PER_SEC = 1_000_000_000
FREQ_MAX_LIMIT = 1 << 24

SNAPSHOT_REGISTERS = {
    "sec_hi": SNAP_SEC_HI, "sec_lo": SNAP_SEC_LO, "ns": SNAP_NS, "frac": SNAP_FRAC,
    "sys_hi": SNAP_SYS_HI, "sys_mid": SNAP_SYS_MID, "sys_frac": SNAP_SYS_FRAC,
}


def port_register(port, offset):
    return PORT_BASE + PORT_STRIDE * port + offset


def port_counter(port, index):
    return COUNTER_BASE + PORT_COUNTER_STRIDE * port + 4 * index


def core_counter(index):
    return CORE_COUNTER_BASE + 4 * index


def clock_cmd_word(command):
    return command & 3


# =============================================================================
# Storage registers: address -> (name, writable mask, reset value)
# =============================================================================

@dataclass(frozen=True)
class Field:
    name: str
    mask: int
    reset: int = 0


STORAGE = {
    IRQ_MASK: Field("IRQ_MASK", 0xFF),
    CLOCK_SEC_HI: Field("CLOCK_SEC_HI", 0xFFFF),
    CLOCK_SEC_LO: Field("CLOCK_SEC_LO", 0xFFFF_FFFF),
    CLOCK_NS: Field("CLOCK_NS", 0x3FFF_FFFF),
    CLOCK_FRAC: Field("CLOCK_FRAC", 0xFFFF_FFFF),
    NOMINAL_INC_HI: Field("NOMINAL_INC_HI", 0xFF, 0x2),
    NOMINAL_INC_LO: Field("NOMINAL_INC_LO", 0xFFFF_FFFF, 0x1555_5555),
    FREQ: Field("FREQ", 0xFFFF_FFFF),
    FREQ_MAX: Field("FREQ_MAX", 0x1FF_FFFF, 0x100_0000),
    PPS_WIDTH: Field("PPS_WIDTH", 0xFFFF, 48_000),
    PEROUT_SEC_HI: Field("PEROUT_SEC_HI", 0xFFFF),
    PEROUT_SEC_LO: Field("PEROUT_SEC_LO", 0xFFFF_FFFF),
    PEROUT_NS: Field("PEROUT_NS", 0x3FFF_FFFF),
    PEROUT_PERIOD_NS: Field("PEROUT_PERIOD_NS", 0xFFFF_FFFF),
    PEROUT_PERIOD_FRAC: Field("PEROUT_PERIOD_FRAC", 0xFFFF_FFFF),
    PEROUT_WIDTH: Field("PEROUT_WIDTH", 0xFFFF),
    EXT_CTRL: Field("EXT_CTRL", 0x3),
    EXT_CORR_LO[0]: Field("EXT_CORR0_LO", 0xFFFF_FFFF),
    EXT_CORR_HI[0]: Field("EXT_CORR0_HI", 0xFF),
    EXT_CORR_LO[1]: Field("EXT_CORR1_LO", 0xFFFF_FFFF),
    EXT_CORR_HI[1]: Field("EXT_CORR1_HI", 0xFF),
    SERVO_CTRL: Field("SERVO_CTRL", 0x3),
    SLAVE_PORT: Field("SLAVE_PORT", 0x7),
    DOMAIN: Field("DOMAIN", 0xFF),
    PARENT_ID_HI: Field("PARENT_ID_HI", 0xFFFF_FFFF),
    PARENT_ID_LO: Field("PARENT_ID_LO", 0xFFFF_FFFF),
    PARENT_PORT: Field("PARENT_PORT", 0xFFFF),
    OWN_ID_HI: Field("OWN_ID_HI", 0xFFFF_FFFF),
    OWN_ID_LO: Field("OWN_ID_LO", 0xFFFF_FFFF),
    OWN_PORT: Field("OWN_PORT", 0xFFFF),
    SERVO_KP: Field("SERVO_KP", 0xFFFF, 25_655),
    SERVO_KI: Field("SERVO_KI", 0xFFFF, 10_995),
    SERVO_SHIFT: Field("SERVO_SHIFT", 0x73F, 0x218),
    STEP_THRESHOLD: Field("STEP_THRESHOLD", 0xFFFF_FFFF, 20_000),
    LOCK_THRESHOLD: Field("LOCK_THRESHOLD", 0xFFFF_FFFF, 100),
    UNLOCK_THRESHOLD: Field("UNLOCK_THRESHOLD", 0xFFFF_FFFF, 1_000),
    OUTLIER_THRESHOLD: Field("OUTLIER_THRESHOLD", 0xFFFF_FFFF, 1_000),
    LOCK_COUNT: Field("LOCK_COUNT", 0xFF, 16),
    HOLDOVER_TIMEOUT: Field("HOLDOVER_TIMEOUT", 0xFFFF_FFFF, 1_953_125),
    INITIAL_DELAY: Field("INITIAL_DELAY", 0xFFFF_FFFF),
}

# Registers that clear the matcher and the delay filter when written
MATCH_CONFIG = (SLAVE_PORT, DOMAIN, PARENT_ID_HI, PARENT_ID_LO, PARENT_PORT, OWN_ID_HI, OWN_ID_LO,
                OWN_PORT)

READ_ONLY = {
    ID: 0x5054_5031,
    VERSION: 0x0001_0000,
}

SERVO_READ_ONLY = (SERVO_STATUS, SERVO_OFFSET_HI, SERVO_OFFSET_LO, SERVO_DELAY_HI, SERVO_DELAY_LO,
                   SERVO_FREQ, SERVO_INTEGRAL)

CLOCK_READ_ONLY = (EPOCH, SNAP_SEC_HI, SNAP_SEC_LO, SNAP_NS, SNAP_FRAC, SNAP_SYS_HI, SNAP_SYS_MID,
                   SNAP_SYS_FRAC)

PORT_STORAGE = {
    PORT_CTRL: Field("PORT_CTRL", 0x1F),
    PORT_RX_CORR_LO: Field("PORT_RX_CORR_LO", 0xFFFF_FFFF),
    PORT_RX_CORR_HI: Field("PORT_RX_CORR_HI", 0xFF),
    PORT_TX_CORR_LO: Field("PORT_TX_CORR_LO", 0xFFFF_FFFF),
    PORT_TX_CORR_HI: Field("PORT_TX_CORR_HI", 0xFF),
}


def strobe_mask(strobes):
    mask = 0
    for lane in range(4):
        if strobes >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def decode(address, ports):
    """Kind of an address: ("storage", field), ("port", port, field), ("counter", port, index),
    ("core_counter", index), ("record", k), or a name; None if no register is there."""
    address &= 0xFFFC
    if address in STORAGE:
        return ("storage", STORAGE[address])
    if address in READ_ONLY or address == CONFIG:
        return ("read_only",)
    if address in (IRQ_STATUS, CLOCK_CMD, PEROUT_CTRL, RECORD_STATUS):
        return ("special",)
    if address in SERVO_READ_ONLY or address in CLOCK_READ_ONLY:
        return ("state",)
    if PORT_BASE <= address < PORT_BASE + PORT_STRIDE * 8:
        port, offset = divmod(address - PORT_BASE, PORT_STRIDE)
        if port < ports and offset in PORT_STORAGE:
            return ("port", port, PORT_STORAGE[offset])
        return None
    if RECORD_WORD0 <= address < RECORD_WORD0 + 4 * RECORD_WORDS:
        return ("record", (address - RECORD_WORD0) // 4)
    if COUNTER_BASE <= address < CORE_COUNTER_BASE:
        port, offset = divmod(address - COUNTER_BASE, PORT_COUNTER_STRIDE)
        if port < ports and offset // 4 < PORT_COUNTERS:
            return ("counter", port, offset // 4)
        return None
    if CORE_COUNTER_BASE <= address < CORE_COUNTER_BASE + 4 * CORE_COUNTERS:
        return ("core_counter", (address - CORE_COUNTER_BASE) // 4)
    return None


# =============================================================================
# Counters and interrupt status
# =============================================================================

# A counter event is registered once and then added, so a write that clears
# a counter keeps the events of the two cycles before its command cycle
CLEAR_KEEPS = 2


class Counters:
    """Port and core counters. cycle is the cycle whose events are added; a
    clear keeps the events of the CLEAR_KEEPS cycles before its own."""

    def __init__(self, ports):
        self.port = [[0] * PORT_COUNTERS for _ in range(ports)]
        self.core = [0] * CORE_COUNTERS
        self.cycle = 0
        self.recent = []

    def start_cycle(self, cycle):
        self.cycle = cycle
        self.recent = [entry for entry in self.recent if entry[0] >= cycle - CLEAR_KEEPS]

    def add_port(self, port, index, amount=1):
        self.port[port][index] = min(COUNTER_MAX, self.port[port][index] + amount)
        self.recent.append((self.cycle, ("port", port, index), amount))

    def add_core(self, index, amount=1):
        self.core[index] = min(COUNTER_MAX, self.core[index] + amount)
        self.recent.append((self.cycle, ("core", index), amount))

    def _kept(self, key):
        return min(COUNTER_MAX, sum(amount for cycle, name, amount in self.recent
                                    if name == key and cycle < self.cycle))

    def clear_port(self, port, index):
        self.port[port][index] = self._kept(("port", port, index))

    def clear_core(self, index):
        self.core[index] = self._kept(("core", index))


class Interrupt:
    def __init__(self):
        self.status = 0
        self.mask = 0

    def set(self, bit):
        self.status |= 1 << bit

    def clear(self, bits):
        self.status &= ~bits & 0xFF

    def line(self):
        return int(bool(self.status & self.mask))
