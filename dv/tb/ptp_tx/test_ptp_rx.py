# =============================================================================
# test_ptp_rx.py : receive tap against the port reference
# =============================================================================

import os
import random
from pathlib import Path

import cocotb

from ptp_bench import RxBench
from ptp_frames import other_frames, pad, ptp_frame, ptp_message, random_ptp, with_ip_header
from ptp_port_ref import (INCREMENT, LAT_MAX, LAT_MIN, MSG_DELAY_RESP, MSG_FOLLOW_UP, MSG_SYNC,
                          SEC_MOD, PortCfg, Tod, TodModel, parse)

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent


def new_bench(dut, seed, tod=None, **kwargs):
    if tod is None:
        tod = TodModel(Tod(1_700_000_000, 999_990_000, 0), INCREMENT)
    bench = RxBench(dut, seed, tod, **kwargs)
    bench.index = 3
    return bench


def count(bench, name, value=None):
    return sum(1 for events in bench.observed.values()
               if name in events and (value is None or events[name] == value))


# =============================================================================
# Ignored frames
# =============================================================================

def ignore_cases(rng):
    """Frames for every reason a PTP frame is ignored, each with the reason
    the reference gives, and frames that are no PTP at all."""
    sync = ptp_message(MSG_SYNC, seq_id=7)
    resp = ptp_message(MSG_DELAY_RESP, seq_id=8, requesting=rng.getrandbits(80))
    udp = ptp_frame(sync, "udp")
    tagged = ptp_frame(resp, "udp", 12)
    cases = [
        (udp, True),
        (ptp_frame(sync, "ethernet"), True),
        (with_ip_header(udp, False, checksum=0x1234), False),
        (with_ip_header(tagged, True, bytes={0: 0x46}), False),
        (with_ip_header(udp, False, bytes={6: 0x20}), False),
        (with_ip_header(udp, False, bytes={7: 0x08}), False),
        (ptp_frame(ptp_message(MSG_SYNC, version=1), "udp"), False),
        (ptp_frame(ptp_message(MSG_SYNC, version=3), "ethernet", 5), False),
        # Lengths: messageLength beyond the UDP length, below the least, and
        # frames cut before the lengths they carry
        (ptp_frame(ptp_message(MSG_SYNC, length=60), "udp"), False),
        (ptp_frame(ptp_message(MSG_DELAY_RESP, length=44, size=54), "udp", 9), False),
        (ptp_frame(ptp_message(MSG_FOLLOW_UP, length=70), "ethernet"), False),
        (udp[:80], False),
        (tagged[:100], False),
        (ptp_frame(ptp_message(MSG_SYNC), "udp", udp_fields={"len": 40}), False),
        (ptp_frame(ptp_message(MSG_SYNC), "udp", ip_fields={"len": 60}), False),
        (ptp_frame(ptp_message(MSG_SYNC), "udp", 7, dport=320), False),
    ]
    cases += [(frame, False) for frame in other_frames(rng)]
    return cases


@cocotb.test()
async def test_ignore_reasons(dut):
    """Each ignore reason and frames that are not PTP, on every transport
    setting and with the tap disabled."""
    rng = random.Random(61)
    bench = new_bench(dut, 62, valid_rate=0.8)
    settings = [PortCfg(), PortCfg(ethernet=False), PortCfg(udp_ipv4=False),
                PortCfg(rx_enable=False)]
    plan = [("frame", pad(b"\x01"), False, 0)]
    for cfg in settings:
        plan += [("idle", 4), ("cfg", cfg), ("idle", 4)]
        for frame, maybe_error in ignore_cases(rng) * 2:
            error = maybe_error and rng.random() < 0.5
            plan.append(("frame", frame, error, rng.choice((0, 1))))
    await bench.run(plan)
    bench.check()
    reasons = {}
    for cfg in settings:
        for frame, _ in ignore_cases(random.Random(0)):
            result = parse(frame, cfg.rx_enable, cfg.ethernet, cfg.udp_ipv4)
            reasons[result.reason or result.verdict] = reasons.get(result.reason or result.verdict, 0) + 1
    dut._log.info("reference verdicts %s", reasons)
    for reason in ("mac_error", "short_frame", "bad_header", "bad_version", "transport_off"):
        assert count(bench, "ignore", reason) > 0, f"no frame ignored for {reason}"


# =============================================================================
# Messages and stamps
# =============================================================================

@cocotb.test()
async def test_messages(dut):
    """Every message type over both transports, with and without a tag, back to
    back and with gaps, under ToD steps: records, messages and counts."""
    rng = random.Random(71)
    tod = TodModel(Tod(1_700_000_000, 999_000_000, 0), INCREMENT)
    for k in range(1, 40):
        tod.step_at(k * 211, Tod(rng.getrandbits(48), rng.randrange(10**9), rng.getrandbits(32)))
    bench = new_bench(dut, 72, tod=tod, valid_rate=0.9)
    bench.cfg = PortCfg(rx_correction=rng.randrange(LAT_MIN, LAT_MAX))
    plan = [("frame", pad(b"\x02"), False, 0)]
    for _ in range(500):
        pick = rng.random()
        if pick < 0.8:
            frame = random_ptp(rng)
        elif pick < 0.9:
            frame = rng.choice(other_frames(rng))
        else:
            frame = random_ptp(rng) + bytes(rng.randrange(256) for _ in range(rng.randrange(1, 200)))
        plan.append(("frame", frame, rng.random() < 0.03, rng.choice((0, 0, 1, 2))))
    await bench.run(plan)
    bench.check()
    dut._log.info("%d records, %d messages, %d general", count(bench, "record"),
                  count(bench, "msg"), count(bench, "general"))
    assert count(bench, "record") > 100 and count(bench, "msg") > 100


@cocotb.test()
async def test_reset_first_frame(dut):
    """Resets in mid-frame and with the line idle: beats up to the first tlast
    after reset are ignored and counted nowhere."""
    rng = random.Random(81)
    bench = new_bench(dut, 82, valid_rate=0.9)
    plan = [("frame", pad(b"\x03"), False, 0)]
    for round_ in range(30):
        plan.append(("reset", rng.randrange(1, 4), rng.randrange(0, 9)))
        for _ in range(rng.randrange(2, 6)):
            frame = random_ptp(rng, msg_type=rng.choice((MSG_SYNC, MSG_FOLLOW_UP, MSG_DELAY_RESP)))
            frame += bytes(rng.randrange(256) for _ in range(rng.randrange(0, 150)))
            plan.append(("frame", frame, False, 0))
        if round_ % 5 == 4:
            plan += [("idle", 10), ("reset", 2, 0), ("idle", 5)]
            plan.append(("frame", random_ptp(rng, msg_type=MSG_SYNC), False, 2))
    await bench.run(plan)
    bench.check()
    counted = count(bench, "record") + count(bench, "general")
    dut._log.info("%d frames sent, %d counted after the resets", bench.frames, counted)
    assert counted > 30


@cocotb.test()
async def test_corrections_at_second(dut):
    """Largest corrections with the ToD next to a second, across the 48-bit
    seconds wrap."""
    rng = random.Random(91)
    tod = TodModel(Tod(SEC_MOD - 1, 999_999_000, 0), INCREMENT)
    starts = [(SEC_MOD - 1, 999_999_990, rng.getrandbits(32)), (0, 3, 0), (9, 991_611_000, 0),
              (12, 8_388_600, 1 << 31)]
    for k in range(1, 150):
        sec, ns, frac = starts[k % len(starts)]
        tod.step_at(k * 53, Tod(sec, ns, frac))
    bench = new_bench(dut, 92, tod=tod, valid_rate=0.95)
    plan = [("frame", pad(b"\x04"), False, 0)]
    for correction in (LAT_MAX, LAT_MIN, LAT_MIN + 1, LAT_MAX - 1):
        plan += [("idle", 4), ("cfg", PortCfg(rx_correction=correction)), ("idle", 4)]
        for _ in range(100):
            msg_type = rng.choice((MSG_SYNC, MSG_DELAY_RESP, MSG_FOLLOW_UP, 1, 2, 3))
            plan.append(("frame", random_ptp(rng, msg_type), False, rng.choice((0, 3))))
    await bench.run(plan)
    bench.check()
    assert count(bench, "record") > 150


# =============================================================================
# Runner
# =============================================================================

def test_ptp_rx():
    from cocotb_tools.runner import get_runner

    import sim_options
    build_dir = Path(os.environ.get("PTP_BUILD_DIR", sim_options.build_root() / "ptp")) / "rx_port"
    sources = [ROOT / "rtl" / "ptp" / "sps_ptp_pkg.sv",
               ROOT / "rtl" / "ptp" / "sps_ptp_stamp.sv",
               ROOT / "rtl" / "ptp" / "sps_ptp_parse.sv",
               ROOT / "rtl" / "ptp" / "sps_ptp_rx_port.sv"]
    runner = get_runner(os.environ.get("SIM", "verilator"))
    runner.build(sources=sources,
                 includes=[ROOT / "rtl" / "common"],
                 hdl_toplevel="sps_ptp_rx_port",
                 build_args=sim_options.build_args("-Wno-fatal", "-Wno-lint", "-Wno-style"),
                 build_dir=build_dir,
                 always=True)
    runner.test(hdl_toplevel="sps_ptp_rx_port",
                test_module="test_ptp_rx",
                test_dir=HERE,
                build_dir=build_dir,
                seed=sim_options.seed(),
                plusargs=sim_options.plusargs("ptp_rx"),
                results_xml=str(build_dir / "results.xml"))


if __name__ == "__main__":
    test_ptp_rx()
