# =============================================================================
# test_ptp_regs.py : register map, access rules, counters and interrupt
# =============================================================================

import re
from pathlib import Path

import pytest

from sps_ptp_model import frames as f
from sps_ptp_model import regs as r
from sps_ptp_model.core import PtpCore
from sps_ptp_model.ports import Beat

PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "ptp" / "sps_ptp_reg_pkg.sv"


def package_addresses():
    text = PACKAGE.read_text()
    found = re.findall(r"localparam logic \[15:0\] PREG_(\w+)\s*=\s*16'h([0-9A-Fa-f_]+)", text)
    return {name.replace("_", ""): int(value.replace("_", ""), 16) for name, value in found}


def test_addresses_match_the_register_package():
    addresses = package_addresses()
    names = {name.replace("_", ""): value for name, value in vars(r).items()
             if isinstance(value, int) and name.isupper()}
    checked = 0
    for name, value in addresses.items():
        if name in names:
            assert names[name] == value, name
            checked += 1
    assert checked > 60
    assert addresses["PORTBASE"] == r.PORT_BASE and addresses["COUNTERBASE"] == r.COUNTER_BASE


def new_core():
    core = PtpCore(4)
    core.reset(0)
    return core


def idle(core, cycles=1, writes=()):
    for index in range(cycles):
        core.begin(0)
        core.cycle({}, {}, 0xF, writes if index == 0 else ())


def test_reset_values():
    core = new_core()
    assert core.read(r.ID) == 0x50545031 and core.read(r.VERSION) == 0x10000
    assert core.read(r.CONFIG) == 4
    assert core.read(r.NOMINAL_INC_HI) == 2 and core.read(r.NOMINAL_INC_LO) == 0x15555555
    assert core.read(r.FREQ_MAX) == 1 << 24 and core.read(r.PPS_WIDTH) == 48_000
    assert core.read(r.SERVO_SHIFT) == 0x218 and core.read(r.LOCK_COUNT) == 16
    assert core.read(r.SERVO_KP) == 25_655 and core.read(r.SERVO_KI) == 10_995
    assert core.read(r.HOLDOVER_TIMEOUT) == 1_953_125


@pytest.mark.parametrize("address", [0x00C, 0x01C, 0x064, 0x0B4, 0x114, 0x180, 0x1E0, 0x24C, 0x27C,
                                     0x324, 0x434, 0x500, 0x5C0, 0x650, 0x700, 0xFFFC])
def test_unmapped_addresses_answer_slverr(address):
    core = new_core()
    assert core.response(address) == r.SLVERR and core.read(address) == 0


def test_strobes_select_bytes_and_fields_read_zero():
    core = new_core()
    core.write(0, r.CLOCK_NS, 0xFFFF_FFFF, 0b0011)
    assert core.read(r.CLOCK_NS) == 0xFFFF
    core.write(0, r.CLOCK_NS, 0xFFFF_FFFF, 0b1111)
    assert core.read(r.CLOCK_NS) == 0x3FFF_FFFF
    core.write(0, r.ID, 0, 0xF)
    assert core.read(r.ID) == 0x50545031 and core.read(r.CLOCK_CMD) == 0


def test_counters_clear_on_any_write_and_saturate():
    core = new_core()
    core.counters.port[1][3] = 5
    core.write(0, r.port_counter(1, 3), 0x1234, 0)
    assert core.read(r.port_counter(1, 3)) == 0
    core.counters.core[2] = r.COUNTER_MAX
    core.counters.add_core(2)
    assert core.read(r.core_counter(2)) == r.COUNTER_MAX


def test_irq_status_write_one_to_clear_under_strobes():
    core = new_core()
    core.irq.status = 0xA0
    core.write(0, r.IRQ_MASK, 0x80, 0xF)
    assert core.irq.line() == 1
    core.write(0, r.IRQ_STATUS, 0x80, 0b0010)
    assert core.irq.status == 0xA0
    core.write(0, r.IRQ_STATUS, 0x80, 0b0001)
    assert core.irq.status == 0x20 and core.irq.line() == 0


def test_external_event_record_read_out():
    core = new_core()
    idle(core, 2, [(r.EXT_CTRL, 1, 0xF)])
    for level in [0] * 5 + [1] * 10:
        core.begin(level)
        core.cycle({}, {}, 0xF)
    head = core.read(r.RECORD_WORD0)
    assert head >> 31 and head >> 20 & 3 == 2 and head >> 16 & 7 == 0
    core.pop()
    assert core.read(r.RECORD_WORD0 + 4) & 0xFFFF == 0
    assert core.read(r.RECORD_WORD0) == 0
    assert core.irq.status >> r.IRQ_EXT_EVENT & 1


def test_clock_set_through_the_registers():
    core = new_core()
    writes = [(r.CLOCK_SEC_LO, 100, 0xF), (r.CLOCK_NS, 5, 0xF)]
    idle(core, 1, writes)
    idle(core, 1, [(r.CLOCK_CMD, r.CMD_SET, 0xF)])
    idle(core, 3)
    assert core.clock.tod.sec == 100 and core.clock.tod.ns == 5
    assert core.read(r.EPOCH) == 1 and core.counters.core[r.SW_STEPS] == 1


def test_receive_counts_and_record():
    core = new_core()
    idle(core, 1, [(r.port_register(2, r.PORT_CTRL), r.RX_ENABLE | r.UDP_IPV4, 0xF)])
    frames = [f.filler(64), f.ptp_frame(0, seq_id=5), f.ptp_frame(0xB), f.ptp_frame(0, version=1)]
    for frame in frames:
        for start in range(0, len(frame), 64):
            chunk = frame[start:start + 64]
            beat = Beat(chunk + bytes(64 - len(chunk)), (1 << len(chunk)) - 1,
                        int(start + 64 >= len(frame)), 0)
            core.begin(0)
            core.cycle({2: beat}, {}, 0xF)
    idle(core, 8)
    assert core.counters.port[2][:6] == [1, 1, 0, 0, 0, 1]
    assert [record.seq_id for record in core.produced[2]] == [5]


def test_refused_writes_have_no_effect():
    core = new_core()
    assert core.write(0, r.CLOCK_NS, 1_000_000_000, 0xF) == r.OKAY
    assert core.write(0, r.CLOCK_CMD, r.CMD_SET, 0xF) == r.SLVERR
    assert core.write(0, r.CLOCK_CMD, r.CMD_STEP, 0xF) == r.SLVERR
    assert core.write(0, r.CLOCK_CMD, r.CMD_SET, 0xE) == r.OKAY
    assert core.write(0, r.FREQ_MAX, (1 << 24) + 1, 0xF) == r.SLVERR
    assert core.read(r.FREQ_MAX) == 1 << 24
    assert core.write(0, r.FREQ_MAX, 100, 0xF) == r.OKAY
    assert core.write(0, r.SLAVE_PORT, 4, 0xF) == r.SLVERR and core.read(r.SLAVE_PORT) == 0
    assert core.write(0, r.PEROUT_CTRL, r.PEROUT_ARM, 0xF) == r.SLVERR
    core.write(0, r.PEROUT_PERIOD_NS, 10, 0xF)
    assert core.write(0, r.PEROUT_CTRL, r.PEROUT_ARM | r.PEROUT_DISARM, 0xF) == r.SLVERR
    core.write(0, r.PEROUT_PERIOD_FRAC, 3 << 16 | 3, 0xF)
    assert core.write(0, r.PEROUT_CTRL, r.PEROUT_ARM, 0xF) == r.SLVERR
    core.write(0, r.PEROUT_PERIOD_FRAC, 3 << 16 | 2, 0xF)
    assert core.write(0, r.PEROUT_CTRL, r.PEROUT_ARM, 0xF) == r.OKAY
    core.write(0, r.SERVO_CTRL, r.SERVO_ENABLE, 0xF)
    assert core.write(0, r.CLOCK_CMD, r.CMD_FREQ, 0xF) == r.SLVERR
