# =============================================================================
# test_ptp_top_streams.py : every port at full rate, message types, ignored frames
# =============================================================================

import os
from pathlib import Path

import cocotb

from ptp_env import PORTS, bring_up, finish, run_seed
from ptp_traffic import Mix, decode, write_capture
from sps_ptp_model import frames as f
from sps_ptp_model import parser as p
from sps_ptp_model import ports as pc
from sps_ptp_model import regs as r

BUILD = Path(os.environ.get("SPS_BUILD", "."))


# =============================================================================
# Full rate
# =============================================================================

@cocotb.test()
async def full_rate_every_port(dut):
    """64-byte frames back to back on every tap and transmit path, half of them events."""
    env = await bring_up(dut, run_seed(1))
    mix = Mix(run_seed(1))
    count = 300
    schedule = []
    for port in range(PORTS):
        for index in range(count):
            if index % 2:
                frame = mix.ptp(msg_type=mix.random.choice(f.EVENT_TYPES[:2]), transport=p.ETHERNET,
                                vlan=False, two_step=True, pad_to=64)
            else:
                frame = f.filler(64, index)
            schedule.append((frame, port))
    for frame, port in schedule:
        env.rx_source[port].send_nowait(frame)
        env.tx_source[port].send_nowait(frame)
    await finish(env)

    # One beat per cycle on every port, in and out
    for port in range(PORTS):
        frames = env.tx_frames(port)[-count:]
        assert [frame.data for frame in frames] == [frame for frame, target in schedule if target == port]
        cycles = [frame.first_cycle for frame in frames]
        taken = env.tx_in_cycles(port)[-count:]
        assert taken == list(range(taken[0], taken[0] + count)), f"port {port}: gaps at the input {taken[:20]}"
        assert cycles == [cycle + 2 for cycle in taken], f"port {port}: output {cycles[:20]}"
    for port in range(PORTS):
        assert env.port_counts[port][pc.RX_EVENT] == count // 2
        assert env.port_counts[port][pc.TX_EVENT] == count // 2


@cocotb.test()
async def event_on_every_port_in_one_cycle(dut):
    """Every tap, transmit path and external input presents a record in the same cycle."""
    env = await bring_up(dut, run_seed(2))
    registers = env.registers
    await registers.set(r.EXT_CTRL, 3)
    for round_index in range(3):
        cycle = env.cycle + 40
        items = []
        for port in range(PORTS):
            vlan = 10 + port if port % 2 else None
            transport = p.UDP_IPV4 if (port + round_index) % 2 else p.ETHERNET
            items.append((cycle, "rx", port, f.ptp_frame(p.DELAY_REQ, transport, vlan, seq_id=port), False))
            items.append((cycle, "tx", port, f.ptp_frame(p.PDELAY_REQ, transport, vlan, seq_id=port), False))
        await env.inject(items)
        await env.wait_sources()
        await env.cycles(40)
    await finish(env)
    assert len(env.records) == 3 * 2 * PORTS
    assert not any(env.port_counts[port][pc.RX_RECORD_DROP] or env.port_counts[port][pc.TX_RECORD_DROP]
                   for port in range(PORTS))


@cocotb.test()
async def ten_sources_in_one_cycle(dut):
    """Taps, transmit paths and both external inputs offer records in one cycle."""
    env = await bring_up(dut, run_seed(3))
    await env.registers.set(r.EXT_CTRL, 3)
    frame = f.ptp_frame(p.SYNC, p.ETHERNET, seq_id=1, two_step=True)
    cycle = env.cycle + 40
    # A one-beat frame at a tap leaves its record three cycles after it, a
    # transmit frame five cycles after its input beat, and an external event
    # rising in c_in enters its queue in c_in + 4
    items = [(cycle, "rx", port, frame, False) for port in range(PORTS)]
    items += [(cycle - 2, "tx", port, frame, False) for port in range(PORTS)]
    pulses = [cocotb.start_soon(env.ext_pulse(index, cycle - 1)) for index in range(2)]
    await env.inject(items)
    for pulse in pulses:
        await pulse
    await env.wait_sources()
    await env.cycles(40)
    await finish(env)
    assert len(env.records) == 2 * PORTS + 2
    assert not any(env.core_counts[:2])


# =============================================================================
# Message types and other traffic
# =============================================================================

@cocotb.test()
async def every_message_type_and_transport(dut):
    env = await bring_up(dut, run_seed(4))
    mix = Mix(run_seed(4))
    expected = {"event": 0, "general": 0}
    sent = [[] for _ in range(PORTS)]
    for msg_type in f.ALL_TYPES:
        for transport in (p.UDP_IPV4, p.ETHERNET):
            for vlan in (False, 100):
                for port in range(PORTS):
                    frame = mix.ptp(msg_type=msg_type, transport=transport, vlan=vlan, two_step=True)
                    await env.send_rx(port, frame)
                    await env.send_tx(port, frame)
                    sent[port].append(frame)
                expected["event" if msg_type < 4 else "general"] += 1
    await finish(env)
    for port in range(PORTS):
        counts = env.port_counts[port]
        assert counts[pc.RX_EVENT] == expected["event"] and counts[pc.RX_GENERAL] == expected["general"]
        assert counts[pc.TX_EVENT] == expected["event"]
        assert not any(counts[pc.RX_IGN_MAC_ERROR:pc.RX_IGN_TRANSPORT + 1])

    # The transmit output decoded by tshark
    for port in range(PORTS):
        frames = [frame for frame in env.tx_frames(port) if frame.data in sent[port]]
        path = BUILD / f"ptp_types_port{port}.pcap"
        write_capture(path, frames)
        rows = decode(path)
        assert len(rows) == len(sent[port])
        for row, frame in zip(rows, sent[port]):
            message = p.locate(frame)
            assert int(row["ptp.v2.messagetype"], 0) == message.msg_type
            assert int(row["ptp.v2.sequenceid"]) == message.seq_id
            assert row["_ws.malformed"] == ""
            if message.transport == p.UDP_IPV4:
                assert row["ip.checksum.status"] == "2" or row["ip.checksum.status"] == "1"
                assert row["udp.checksum.status"] == "1", row


@cocotb.test()
async def ignored_and_other_frames(dut):
    """Frames each tap ignores, by reason, and traffic that is not PTP."""
    ctrl = [r.RX_ENABLE | r.TX_ENABLE | r.ETHERNET | r.UDP_IPV4] * 3 + [r.RX_ENABLE | r.TX_ENABLE | r.ETHERNET]
    env = await bring_up(dut, run_seed(5), ctrl=ctrl)
    mix = Mix(run_seed(5))
    cases = [
        (f.ptp_frame(p.SYNC), True, pc.RX_IGN_MAC_ERROR),
        (f.with_bytes(f.ptp_frame(p.DELAY_REQ), 24, b"\xde\xad"), False, pc.RX_IGN_HEADER),
        (f.frame(f.message(p.SYNC), flags=1), False, pc.RX_IGN_HEADER),
        (f.frame(f.message(p.SYNC), frag=8), False, pc.RX_IGN_HEADER),
        (f.ptp_frame(p.SYNC)[:80], False, pc.RX_IGN_SHORT),
        (f.ptp_frame(p.DELAY_RESP, length=44), False, pc.RX_IGN_SHORT),
        (f.ptp_frame(p.SYNC, p.ETHERNET)[:50], False, pc.RX_IGN_SHORT),
        (f.ptp_frame(p.SYNC, version=1), False, pc.RX_IGN_VERSION),
        (f.ptp_frame(p.ANNOUNCE, vlan=5, version=3), False, pc.RX_IGN_VERSION),
    ]
    for port in range(PORTS):
        for frame, error, _ in cases:
            await env.send_rx(port, frame, mac_error=error)
        for _ in range(6):
            await env.send_rx(port, mix.other())
            await env.send_tx(port, mix.other())
    await finish(env)
    for port in range(PORTS):
        counts = env.port_counts[port]
        expected = [0] * pc.PORT_COUNTERS
        for frame, error, reason in cases:
            if port == 3 and not error and p.locate(frame).transport == p.UDP_IPV4:
                reason = pc.RX_IGN_TRANSPORT
            expected[reason] += 1
        assert counts[:pc.RX_IGN_TRANSPORT + 1] == expected[:pc.RX_IGN_TRANSPORT + 1], (port, counts)
    assert env.records == []
