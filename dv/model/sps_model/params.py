# =============================================================================
# params.py : flow parameters, global configuration and register images
# =============================================================================

from dataclasses import dataclass, field, fields, replace

from .fixed import RATE_FRAC, ceil_shift, to_rate

# =============================================================================
# Design constants
# =============================================================================

NUM_FLOWS = 512
NUM_SLOTS = 16384
SLOT_BYTES = 2048
BEAT_BYTES = 64
MIN_DGRAM = 40
MAX_DGRAM = 2048
LEGBUF_BEATS = 512
DESC_FIFO_DEPTH = 256
DEC_QUEUE_DEPTH = 32
MAX_WRITES = 128
MAX_READS = 64
EGRESS_FIFO_BEATS = 512
MAX_FRAME_BEATS = 33
LAMBDA_NS = 20
PACER_SLACK_NS = 4
EXTRACT_CYCLES = 4
FLOW_LOOP_CYCLES = 6
REG_PLACES = 2
LK_WAYS = 4
LK_DEPTH = 1024
LK_STAGE_DEPTH = 8

MASK32 = (1 << 32) - 1


def beats(length):
    return (length + BEAT_BYTES - 1) // BEAT_BYTES


# =============================================================================
# Per-flow parameters
# =============================================================================

@dataclass
class FlowParams:
    ring_base: int = 0
    ring_log: int = 2
    class_two: int = 0
    vlan_en: int = 0
    tick: int = 0
    delay: int = 0
    rate_x: int = 0
    rate_t: int = 0
    tau: int = 0
    nominal_len: int = 0
    vlan_pcp: int = 0
    vlan_vid: int = 0
    dst_mac: int = 0
    src_mac: int = 0
    src_ip: int = 0
    dst_ip: int = 0
    src_port: int = 0
    dst_port: int = 0
    ssrc: int = 0
    dscp: int = 0

    @property
    def ring_size(self):
        return 1 << self.ring_log

    def frame_length(self, length):
        return length + (18 if self.vlan_en else 14)

    def delta(self):
        """Minimal initial due date in whole ns."""
        period = (self.nominal_len * self.rate_t) >> RATE_FRAC
        peak = ceil_shift(self.nominal_len * self.rate_x, RATE_FRAC)
        return max(0, min(period - peak + 1, self.tau))

    def to_regs(self):
        regs = [0] * 18
        regs[0] = ((self.ring_base & 0x3FFF) | (self.ring_log & 0xF) << 16
                   | (self.class_two & 1) << 24 | (self.vlan_en & 1) << 25)
        regs[1] = self.tick & MASK32
        regs[2] = (self.tick >> 32) & 0xFFFFFF
        regs[3] = self.delay & 0x3FFFFFFF
        regs[4] = self.rate_x & MASK32
        regs[5] = (self.rate_x >> 32) & 0x3FFF
        regs[6] = self.rate_t & MASK32
        regs[7] = (self.rate_t >> 32) & 0x3FFF
        regs[8] = self.tau & MASK32
        regs[9] = ((self.nominal_len & 0xFFF) | (self.vlan_pcp & 7) << 16
                   | (self.vlan_vid & 0xFFF) << 20)
        regs[10] = self.dst_mac & MASK32
        regs[11] = (self.dst_mac >> 32) & 0xFFFF | (self.src_mac & 0xFFFF) << 16
        regs[12] = (self.src_mac >> 16) & MASK32
        regs[13] = self.src_ip & MASK32
        regs[14] = self.dst_ip & MASK32
        regs[15] = (self.src_port & 0xFFFF) | (self.dst_port & 0xFFFF) << 16
        regs[16] = self.ssrc & MASK32
        regs[17] = self.dscp & 0x3F
        return regs

    @classmethod
    def from_regs(cls, regs):
        return cls(
            ring_base=regs[0] & 0x3FFF,
            ring_log=(regs[0] >> 16) & 0xF,
            class_two=(regs[0] >> 24) & 1,
            vlan_en=(regs[0] >> 25) & 1,
            tick=regs[1] | (regs[2] & 0xFFFFFF) << 32,
            delay=regs[3] & 0x3FFFFFFF,
            rate_x=regs[4] | (regs[5] & 0x3FFF) << 32,
            rate_t=regs[6] | (regs[7] & 0x3FFF) << 32,
            tau=regs[8],
            nominal_len=regs[9] & 0xFFF,
            vlan_pcp=(regs[9] >> 16) & 7,
            vlan_vid=(regs[9] >> 20) & 0xFFF,
            dst_mac=regs[10] | (regs[11] & 0xFFFF) << 32,
            src_mac=(regs[11] >> 16) | regs[12] << 16,
            src_ip=regs[13],
            dst_ip=regs[14],
            src_port=regs[15] & 0xFFFF,
            dst_port=regs[15] >> 16,
            ssrc=regs[16],
            dscp=regs[17] & 0x3F,
        )

    def copy(self, **changes):
        return replace(self, **changes)


# Writable bits of each FLOW_PARAM register
FLOW_PARAM_MASKS = [
    0x030F3FFF, MASK32, 0x00FFFFFF, 0x3FFFFFFF, MASK32, 0x3FFF, MASK32, 0x3FFF,
    MASK32, 0xFFF70FFF, MASK32, MASK32, MASK32, MASK32, MASK32, MASK32, MASK32,
    0x3F,
]


# =============================================================================
# Global configuration
# =============================================================================

@dataclass
class GlobalConfig:
    rx_enable: int = 0
    buf_base: int = 0
    port_rate: int = 0x147AE148
    port_overhead: int = 24
    egress_latency: int = 0
    resync_k: int = 2
    stale_window: int = 10_000_000
    leg_holdoff: int = 1_000_000
    map_limit: int = 100_000_000

    @property
    def effective_k(self):
        return max(self.resync_k, 1)


# =============================================================================
# Register map
# =============================================================================

@dataclass(frozen=True)
class Register:
    name: str
    address: int
    reset: int
    access: str
    mask: int = MASK32


REGISTERS = [
    Register("ID", 0x000, 0x53505331, "RO"),
    Register("VERSION", 0x004, 0x00010000, "RO"),
    Register("CTRL", 0x008, 0, "RW", 0x1),
    Register("STATUS", 0x00C, 0, "RO", 0x1),
    Register("BUF_BASE_LO", 0x010, 0, "RW", 0xFFFFF800),
    Register("BUF_BASE_HI", 0x014, 0, "RW", 0xFFFF),
    Register("PORT_RATE_LO", 0x018, 0x147AE148, "RW"),
    Register("PORT_RATE_HI", 0x01C, 0, "RW", 0x3FFF),
    Register("PORT_OVERHEAD", 0x020, 24, "RW", 0xFF),
    Register("EGRESS_LATENCY", 0x024, 0, "RW", 0xFFFF),
    Register("RESYNC_K", 0x028, 2, "RW", 0xF),
    Register("STALE_WINDOW", 0x02C, 10_000_000, "RW"),
    Register("LEG_HOLDOFF", 0x030, 1_000_000, "RW"),
    Register("MAP_LIMIT", 0x034, 100_000_000, "RW"),
    Register("IRQ_STATUS", 0x040, 0, "W1C", 0xFF),
    Register("IRQ_MASK", 0x044, 0, "RW", 0xFF),
    Register("FLOW_SEL", 0x100, 0, "RW", 0x1FF),
    Register("FLOW_CMD", 0x104, 0, "WO", 0x7),
    Register("FLOW_STATUS", 0x108, 0, "RO", 0xF),
    *[Register(f"FLOW_PARAM{i}", 0x140 + 4 * i, 0, "RW", FLOW_PARAM_MASKS[i])
      for i in range(18)],
    Register("LK_KEY_IP", 0x200, 0, "RW"),
    Register("LK_KEY_PORT", 0x204, 0, "RW", 0x1FFFF),
    Register("LK_ENTRY", 0x208, 0, "RW", 0x1FF133FF),
    Register("LK_CMD", 0x20C, 0, "WO", 0x7),
    Register("LK_STATUS", 0x210, 0, "RO", 0x30F),
    Register("LK_RD_KEY_IP", 0x214, 0, "RO"),
    Register("LK_RD_KEY_PORT", 0x218, 0, "RO", 0x1FFFF),
    Register("LK_RD_ENTRY", 0x21C, 0, "RO", 0x1FF10000),
    Register("LK_HASH01", 0x220, None, "RO", 0x03FF03FF),
    Register("LK_HASH23", 0x224, None, "RO", 0x03FF03FF),
    Register("CNT_SEL", 0x300, 0, "RW", 0x31FF010F),
    Register("CNT_CMD", 0x304, 0, "WO", 0x3),
    Register("CNT_STATUS", 0x308, 0, "RO", 0x1),
    Register("CNT_DATA_LO", 0x30C, 0, "RO"),
    Register("CNT_DATA_HI", 0x310, 0, "RO", 0xFFFF),
]

REGISTER_BY_NAME = {register.name: register for register in REGISTERS}
MAPPED_ADDRESSES = {register.address for register in REGISTERS}

# Flow command and lookup command codes
FLOW_WRITE, FLOW_READ, FLOW_ENABLE, FLOW_DISABLE = 1, 2, 3, 4
LK_STAGE, LK_COMMIT, LK_READ, LK_CLEAR = 1, 2, 3, 4
CNT_READ, CNT_READ_CLEAR = 1, 2

# Interrupt status bits
IRQ_WRITE_ERROR = 0
IRQ_READ_ERROR = 1
IRQ_RX_OVERFLOW = 2
IRQ_CFG_REFUSED = 3
IRQ_COMMIT_DONE = 4
IRQ_FLOW_DRAINED = 5
IRQ_LATE_LAUNCH = 6
IRQ_OVERDUE = 7
