# =============================================================================
# test_ptp_tx.py : transmit path against the port reference
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether

from ptp_bench import TX_LATENCY, TxBench
from ptp_frames import other_frames, pad, ptp_frame, ptp_message, random_ptp, with_ip_header
from ptp_port_ref import (INCREMENT, LAT_MAX, LAT_MIN, LEAST_LENGTH, MSG_DELAY_REQ,
                          MSG_DELAY_RESP, MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_SYNC, SEC_MOD,
                          PortCfg, Tod, TodModel, parse, tx_one_step)

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent

# =============================================================================
# Traffic
# =============================================================================

def random_frame(rng):
    """A PTP frame, another frame, or a long one; some end in error."""
    pick = rng.random()
    if pick < 0.65:
        frame = random_ptp(rng)
    elif pick < 0.85:
        frame = rng.choice(other_frames(rng))
    else:
        frame = random_ptp(rng) + bytes(rng.randrange(256) for _ in range(rng.randrange(1, 300)))
    return frame, rng.random() < 0.05


def scapy_check(frame_in, frame_out, egress, cfg):
    """One-step Sync: originTimestamp and zero UDP checksum, read by scapy;
    every other frame unchanged."""
    if not tx_one_step(frame_in, cfg):
        assert frame_out == frame_in, "frame changed without one-step insertion"
        return
    sent = Ether(frame_out)
    original = Ether(frame_in)
    assert sent[UDP].chksum == 0, f"UDP checksum {sent[UDP].chksum:#x} not zeroed"
    header = IP(bytes(sent[IP])[:20])
    checksum = header.chksum
    del header.chksum
    assert IP(bytes(header)).chksum == checksum, "IPv4 header checksum no longer valid"
    payload = bytes(sent[UDP].payload)
    before = bytes(original[UDP].payload)
    assert payload[34:40] == egress.sec.to_bytes(6, "big"), "originTimestamp seconds"
    assert payload[40:44] == egress.ns.to_bytes(4, "big"), "originTimestamp ns"
    assert payload[:34] == before[:34] and payload[44:] == before[44:], "message changed outside originTimestamp"


def new_bench(dut, seed, tod=None, **kwargs):
    if tod is None:
        tod = TodModel(Tod(1_700_000_000, 999_990_000, 0), INCREMENT)
    bench = TxBench(dut, seed, tod, **kwargs)
    bench.index = 5
    return bench


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_full_rate(dut):
    """Back-to-back 64-byte frames and longer ones at one beat per cycle: every
    beat leaves exactly two cycles after it was taken, and tready never falls."""
    rng = random.Random(11)
    bench = new_bench(dut, 12, max_cycles=20_000)
    bench.cfg = PortCfg(one_step=True, tx_correction=rng.randrange(LAT_MIN, LAT_MAX))
    plan = [("frame", pad(b"\x00" * 64), False, 0)]
    for _ in range(400):
        if rng.random() < 0.6:
            frame = random_ptp(rng, transport="ethernet", vlan=0,
                               msg_type=rng.choice((0, 1, 8, 0xB, 0xC)))
            frame = frame[:64].ljust(64, b"\x00")
        elif rng.random() < 0.5:
            frame = random_ptp(rng, transport="udp")
        else:
            frame = rng.choice(other_frames(rng))
        plan.append(("frame", frame, False, 0))
    await bench.run(plan)
    bench.check(full_rate=True, scapy_check=scapy_check)
    first, last = bench.accepted[0][0], bench.accepted[-1][0]
    assert last - first + 1 == len(bench.accepted), "input not taken at one beat per cycle"
    assert all(bench.s_ready[c] for c in range(first, last + 1))
    dut._log.info("%d beats in %d cycles, latency %d", len(bench.accepted), last - first + 1, TX_LATENCY)


@cocotb.test()
async def test_backpressure(dut):
    """Random tready and tvalid with every message type, both transports,
    VLAN, long and errored frames."""
    rng = random.Random(21)
    bench = new_bench(dut, 22, max_cycles=60_000, valid_rate=0.8, ready_rate=0.6)
    bench.cfg = PortCfg(one_step=True, tx_correction=rng.randrange(LAT_MIN, LAT_MAX))
    plan = [("frame", pad(b"\x00"), False, 0)]
    for count in range(600):
        frame, error = random_frame(rng)
        plan.append(("frame", frame, error, rng.choice((0, 0, 0, 1, 3))))
        if count == 300:
            plan += [("idle", 8), ("cfg", PortCfg(one_step=False, ethernet=False,
                                                  tx_correction=rng.randrange(LAT_MIN, LAT_MAX))),
                     ("idle", 8)]
    await bench.run(plan)
    frames = bench.check(scapy_check=scapy_check)
    assert len(frames) == 600


@cocotb.test()
async def test_one_step(dut):
    """One-step Sync over UDP/IPv4 with and without a tag, while its first or
    second beat waits for tready; over Ethernet unchanged and counted."""
    rng = random.Random(31)
    bench = new_bench(dut, 32, max_cycles=20_000)
    bench.cfg = PortCfg(one_step=True, tx_correction=LAT_MAX)
    # Stalls of one to five cycles at every phase of the frames
    bench.ready_pattern = lambda cycle: (cycle % 7) not in (3, 4) and (cycle % 11) != 5
    plan = [("frame", pad(b"\x00"), False, 0)]
    for count in range(200):
        vlan = rng.choice((None, 100))
        kind = count % 6
        if kind == 0:
            frame = random_ptp(rng, MSG_SYNC, "udp", vlan or 0, False)
        elif kind == 1:
            frame = random_ptp(rng, MSG_SYNC, "udp", vlan or 0, True)
        elif kind == 2:
            frame = random_ptp(rng, MSG_SYNC, "ethernet", vlan or 0, False)
        elif kind == 3:
            frame = random_ptp(rng, MSG_DELAY_REQ, "udp", vlan or 0)
        elif kind == 4:
            frame = random_ptp(rng, MSG_SYNC, "udp", vlan or 0, False) + bytes(rng.randrange(1, 200))
        else:
            # Sync on the general port, and one in a fragment, which is no PTP
            frame = random_ptp(rng, MSG_SYNC, "udp", 0, False)
            if rng.random() < 0.5:
                frame = with_ip_header(frame, False, bytes={6: 0x20})
            else:
                frame = ptp_frame(ptp_message(MSG_SYNC, seq_id=count), "udp", None, dport=320)
        plan.append(("frame", frame, False, rng.choice((0, 1))))
    plan += [("idle", 10), ("cfg", PortCfg(one_step=False, tx_correction=LAT_MIN)), ("idle", 10)]
    for count in range(40):
        plan.append(("frame", random_ptp(rng, MSG_SYNC, "udp", 0, False), False, 0))
    await bench.run(plan)
    frames = bench.check(scapy_check=scapy_check)
    inserted = sum(1 for f in frames if f[0] != f[1])
    counted = sum(1 for e in bench.observed.values() if "one_step" in e)
    ethernet = sum(1 for e in bench.observed.values() if "one_step_ethernet" in e)
    dut._log.info("%d frames, %d inserted, %d counted, %d over Ethernet", len(frames), inserted,
                  counted, ethernet)
    assert inserted > 50 and counted == inserted and ethernet > 20


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset with frames in flight at the input and the output: the abort beat
    leaves first, the input is dropped up to its first tlast and counted once."""
    rng = random.Random(41)
    bench = new_bench(dut, 42, max_cycles=40_000, valid_rate=0.9, ready_rate=0.7)
    bench.cfg = PortCfg(one_step=True, tx_correction=rng.randrange(LAT_MIN, LAT_MAX))
    plan = [("frame", pad(b"\x00"), False, 0)]
    for round_ in range(24):
        for _ in range(rng.randrange(2, 6)):
            frame = random_ptp(rng) + bytes(rng.randrange(256) for _ in range(rng.randrange(0, 250)))
            plan.append(("frame", frame, False, 0))
        plan.append(("reset", rng.randrange(1, 4), rng.randrange(0, 12)))
        for _ in range(rng.randrange(2, 6)):
            frame = random_ptp(rng) + bytes(rng.randrange(256) for _ in range(rng.randrange(0, 250)))
            plan.append(("frame", frame, False, 0))
        if round_ % 6 == 5:
            # Reset with the line idle: the first frame after it is dropped
            plan += [("idle", 20), ("reset", 2, 0), ("idle", 6)]
    await bench.run(plan)
    bench.check(scapy_check=scapy_check)
    drops = sum(1 for e in bench.observed.values() if "reset_drop" in e)
    dut._log.info("%d segments, %d dropped frames counted", len(bench.segments()), drops)
    assert drops >= len(bench.segments()) - 1


@cocotb.test()
async def test_corrections_at_second(dut):
    """Largest positive and negative corrections with the ToD next to a second,
    and steps that change the epoch, on records, Delay_Req and one-step."""
    rng = random.Random(51)
    tod = TodModel(Tod(SEC_MOD - 1, 999_999_000, 0), INCREMENT)
    starts = [(SEC_MOD - 1, 999_999_990, rng.getrandbits(32)), (7, 0, 0),
              (8, 999_990_000, 0), (SEC_MOD - 1, 5, 1 << 31), (0, 8_388_607, 0)]
    for k in range(1, 120):
        sec, ns, frac = starts[k % len(starts)]
        tod.step_at(k * 97, Tod(sec, ns, frac))
    bench = new_bench(dut, 52, tod=tod, max_cycles=30_000, valid_rate=0.9, ready_rate=0.8)
    plan = [("frame", pad(b"\x00"), False, 0)]
    corrections = (LAT_MAX, LAT_MIN, LAT_MAX - 1, LAT_MIN + 1, 0)
    for phase, correction in enumerate(corrections):
        plan += [("idle", 6), ("cfg", PortCfg(one_step=True, tx_correction=correction)), ("idle", 6)]
        for _ in range(120):
            msg_type = rng.choice((MSG_SYNC, MSG_DELAY_REQ, MSG_PDELAY_REQ, MSG_DELAY_RESP))
            plan.append(("frame", random_ptp(rng, msg_type, two_step=rng.random() < 0.3), False,
                         rng.choice((0, 2))))
    await bench.run(plan)
    frames = bench.check(scapy_check=scapy_check)
    carries = sum(1 for f in frames if f[2].sec != 0 and f[2].ns < 8_388_608)
    dut._log.info("%d frames, %d stamps within 2^23 ns after a second", len(frames), carries)
    assert carries > 20


@cocotb.test()
async def test_lengths_unchecked(dut):
    """Event messages whose messageLength, IPv4 total length or UDP length is
    short or beyond the frame: recorded, counted and stamped as any other."""
    rng = random.Random(61)
    bench = new_bench(dut, 62, max_cycles=30_000, valid_rate=0.9, ready_rate=0.8)
    bench.cfg = PortCfg(one_step=True, tx_correction=rng.randrange(LAT_MIN, LAT_MAX))
    plan = [("frame", pad(b"\x00"), False, 0)]
    faults = ("message_short", "message_long", "total_long", "total_short", "udp_short",
              "udp_long")
    for count in range(240):
        fault = faults[count % len(faults)]
        msg_type = rng.choice((MSG_SYNC, MSG_DELAY_REQ, MSG_PDELAY_REQ, MSG_PDELAY_RESP))
        two_step = rng.random() < 0.4
        transport = "ethernet" if fault.startswith("message") and rng.random() < 0.5 else "udp"
        vlan = rng.choice((None, rng.randrange(1, 4095)))
        length = None
        if fault == "message_short":
            length = rng.randrange(0, LEAST_LENGTH[msg_type])
        elif fault == "message_long":
            length = rng.randrange(LEAST_LENGTH[msg_type] + 200, 1 << 16)
        message = ptp_message(msg_type, seq_id=rng.randrange(1 << 16), domain=rng.randrange(256),
                              two_step=two_step, correction=rng.randrange(-(1 << 40), 1 << 40),
                              clock_id=rng.getrandbits(64), port_number=rng.randrange(1 << 16),
                              body_sec=rng.getrandbits(48), body_ns=rng.randrange(10**9),
                              length=length)
        ip_fields, udp_fields = None, None
        udp_length = 8 + len(message)
        if fault == "total_long":
            ip_fields = {"len": rng.randrange(20 + udp_length + 64, 1 << 16)}
        elif fault == "total_short":
            ip_fields = {"len": rng.randrange(20, 20 + udp_length)}
        elif fault == "udp_short":
            udp_fields = {"len": rng.randrange(0, udp_length)}
        elif fault == "udp_long":
            udp_fields = {"len": rng.randrange(udp_length + 1, 1 << 16)}
        frame = ptp_frame(message, transport, vlan, ip_fields=ip_fields, udp_fields=udp_fields)
        assert parse(frame, True, True, True).reason == "short_frame", f"{fault} frame not short"
        plan.append(("frame", frame, False, rng.choice((0, 0, 2))))
    await bench.run(plan)
    # scapy does not dissect UDP behind a wrong IPv4 total length, so the
    # inserted time is checked against the reference bytes only
    frames = bench.check()
    records = sum(1 for e in bench.observed.values() if "record" in e)
    inserted = sum(1 for f in frames if f[0] != f[1])
    dut._log.info("%d frames, %d records, %d one-step insertions", len(frames), records, inserted)
    assert len(frames) == 240 and records > 100 and inserted > 10


# =============================================================================
# Runner
# =============================================================================

def sources():
    return [ROOT / "rtl" / "ptp" / "sps_ptp_pkg.sv",
            ROOT / "rtl" / "ptp" / "sps_ptp_stamp.sv",
            ROOT / "rtl" / "ptp" / "sps_ptp_parse.sv",
            ROOT / "rtl" / "ptp" / "sps_ptp_tx_pipe.sv",
            ROOT / "rtl" / "ptp" / "sps_ptp_tx_port.sv",
            ROOT / "formal" / "sps_ptp_tx_pipe_sva.sv"]


def test_ptp_tx():
    from cocotb_tools.runner import get_runner

    import sim_options
    build_dir = Path(os.environ.get("PTP_BUILD_DIR", sim_options.build_root() / "ptp")) / "tx_port"
    runner = get_runner(os.environ.get("SIM", "verilator"))
    runner.build(sources=sources(),
                 includes=[ROOT / "rtl" / "common"],
                 hdl_toplevel="sps_ptp_tx_port",
                 build_args=sim_options.build_args("-Wno-fatal", "-Wno-lint", "-Wno-style"),
                 build_dir=build_dir,
                 always=True)
    runner.test(hdl_toplevel="sps_ptp_tx_port",
                test_module="test_ptp_tx",
                test_dir=HERE,
                build_dir=build_dir,
                seed=sim_options.seed(),
                plusargs=sim_options.plusargs("ptp_tx"),
                results_xml=str(build_dir / "results.xml"))


if __name__ == "__main__":
    test_ptp_tx()
