# =============================================================================
# test_ptp_top_records.py : record queue full, drops and readout under traffic
# =============================================================================

import cocotb

from ptp_env import PORTS, bring_up, finish, run_seed
from ptp_traffic import Mix
from sps_ptp_model import parser as p
from sps_ptp_model import ports as pc
from sps_ptp_model import regs as r
from sps_ptp_model.records import record_from_words


@cocotb.test()
async def record_queue_full(dut):
    """The queue fills to 256, the source queue to four, then records are dropped."""
    env = await bring_up(dut, run_seed(31))
    registers = env.registers
    await registers.set(r.IRQ_MASK, 1 << r.IRQ_RECORD_DROP)
    mix = Mix(run_seed(31))
    extra = 20
    total = 256 + 4 + extra
    for index in range(total):
        await env.send_rx(0, mix.ptp(msg_type=p.DELAY_REQ, transport=p.ETHERNET, vlan=False, seq_id=index))
        await env.cycles(2)
    await env.wait_sources()
    await env.cycles(100)
    assert await registers.get(r.RECORD_STATUS) == 256
    assert await registers.get(r.IRQ_STATUS) >> r.IRQ_RECORD_DROP & 1
    assert await registers.get(r.port_counter(0, pc.RX_RECORD_DROP)) == extra
    assert env.trace.misc[-1] >> 3 & 1, "irq_o with RECORD_DROP enabled"

    # The queue works again once read
    records = await registers.drain_records()
    assert [record_from_words(words).seq_id for words in records] == list(range(256 + 4))
    for index in range(5):
        await env.send_rx(1, mix.ptp(msg_type=p.SYNC, transport=p.UDP_IPV4, seq_id=1000 + index))
    await finish(env)
    assert [record_from_words(words).seq_id for words in env.records] == [1000 + index for index in range(5)]


@cocotb.test()
async def readout_during_traffic(dut):
    """Software reads records while every port offers them at a moderate rate."""
    env = await bring_up(dut, run_seed(32))
    registers = env.registers
    await registers.set(r.IRQ_MASK, 1 << r.IRQ_RECORD_READY)
    mix = Mix(run_seed(32))
    read = []
    reading = [True]

    async def reader():
        while reading[0]:
            words = await registers.read_record()
            if words[0] >> 31:
                read.append(words)
            else:
                await env.cycles(8)

    task = cocotb.start_soon(reader())
    for _ in range(40):
        for port in range(PORTS):
            await env.send_rx(port, mix.ptp(msg_type=mix.random.choice([p.SYNC, p.DELAY_REQ, p.FOLLOW_UP])))
            await env.send_tx(port, mix.ptp(msg_type=mix.random.choice([p.DELAY_REQ, p.PDELAY_RESP])))
        await env.cycles(16)
    await env.wait_sources()
    await env.cycles(400)
    reading[0] = False
    await task
    await finish(env)
    assert len(read) + len(env.records) == sum(env.port_counts[port][pc.RX_EVENT] + env.port_counts[port][pc.TX_EVENT]
                                               for port in range(PORTS))
