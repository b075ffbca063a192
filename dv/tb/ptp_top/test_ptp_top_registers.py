# =============================================================================
# test_ptp_top_registers.py : reset values, access rules, counters and interrupt
# =============================================================================

import cocotb

from ptp_env import PORTS, PtpEnv, finish, run_seed
from sps_ptp_model import frames as f
from sps_ptp_model import parser as p
from sps_ptp_model import regs as r

HOLES = [0x00C, 0x018, 0x01C, 0x064, 0x068, 0x06C, 0x074, 0x09C, 0x0B4, 0x0FC, 0x114, 0x118, 0x11C,
         0x180, 0x1A0, 0x1E4, 0x24C, 0x25C, 0x27C, 0x2FC, 0x324, 0x3FC, 0x434, 0x438, 0x43C, 0x500,
         0x5C4, 0x64C, 0x650, 0x700, 0xFFFC]


def every_register(ports):
    addresses = list(r.STORAGE) + list(r.READ_ONLY) + [r.CONFIG, r.IRQ_STATUS, r.CLOCK_CMD, r.PEROUT_CTRL,
                                                        r.RECORD_STATUS] + list(r.SERVO_READ_ONLY)
    addresses += list(r.CLOCK_READ_ONLY)
    for port in range(ports):
        addresses += [r.port_register(port, offset) for offset in r.PORT_STORAGE]
        addresses += [r.port_counter(port, index) for index in range(r.PORT_COUNTERS)]
    addresses += [r.core_counter(index) for index in range(r.CORE_COUNTERS)]
    return sorted(addresses)


@cocotb.test()
async def reset_values_and_holes(dut):
    env = PtpEnv(dut, run_seed(41))
    await env.start()
    registers = env.registers
    for address in every_register(PORTS):
        await registers.read(address)
    for address in HOLES:
        await registers.read(address)
        await registers.write(address, 0xFFFF_FFFF)
    # Read-only registers keep their value after a write
    for address in (r.ID, r.VERSION, r.CONFIG, r.EPOCH, r.SERVO_STATUS, r.RECORD_STATUS):
        await registers.write(address, 0x5A5A_5A5A)
        await registers.read(address)
    await finish(env, drain=False)


@cocotb.test()
async def strobes_and_fields(dut):
    env = PtpEnv(dut, run_seed(42))
    await env.start()
    registers = env.registers
    for address in sorted(r.STORAGE):
        if address in (r.SERVO_CTRL,) + r.MATCH_CONFIG:
            continue
        for value, strobes in ((0xFFFF_FFFF, 0xF), (0x1234_5678, 0x5), (0, 0x2), (0xA5A5_A5A5, 0x8)):
            await strobed(env, address, value, strobes)
            await registers.read(address)
    for port in range(PORTS):
        await registers.write(r.port_register(port, r.PORT_CTRL), 0xFFFF_FFFF)
        await registers.read(r.port_register(port, r.PORT_CTRL))
    await finish(env, drain=False)


async def strobed(env, address, value, strobes):
    """A write whose strobes select bytes that may not be contiguous."""
    from cocotb.triggers import Event
    from cocotbext.axi.axil_master import AxiLiteWriteRespCmd
    from cocotbext.axi.constants import AxiProt
    write = env.registers.master.write_if
    done = Event()
    write.in_flight_operations += 1
    write._idle.clear()
    await write.int_write_resp_command_queue.put(AxiLiteWriteRespCmd(address, 4, 1, AxiProt.NONSECURE, done))
    aw = write.aw_channel._transaction_obj()
    aw.awaddr = address
    aw.awprot = AxiProt.NONSECURE
    w = write.w_channel._transaction_obj()
    w.wdata = value
    w.wstrb = strobes
    await write.aw_channel.send(aw)
    await write.w_channel.send(w)
    await done.wait()


@cocotb.test()
async def counters_and_interrupt(dut):
    env = PtpEnv(dut, run_seed(43))
    await env.start()
    registers = env.registers
    for port in range(PORTS):
        await registers.port_ctrl(port, r.RX_ENABLE | r.TX_ENABLE | r.UDP_IPV4)
    await env.warm_up()
    for port in range(PORTS):
        for seq in range(3):
            await env.send_rx(port, f.ptp_frame(p.SYNC, seq_id=seq))
            await env.send_rx(port, f.ptp_frame(p.SYNC, p.ETHERNET, seq_id=seq))
            await env.send_rx(port, f.ptp_frame(p.ANNOUNCE, seq_id=seq))
        await env.cycles(20)
    await env.wait_sources()
    await env.cycles(40)
    for port in range(PORTS):
        for index in range(r.PORT_COUNTERS):
            await registers.read(r.port_counter(port, index))
    await registers.write(r.port_counter(1, 0), 0)
    await strobed(env, r.port_counter(2, 1), 0, 0)
    await registers.read(r.port_counter(1, 0))
    await registers.read(r.port_counter(2, 1))

    # Status bits stay until written with a one, irq_o follows the mask
    await registers.read(r.IRQ_STATUS)
    await registers.set(r.IRQ_MASK, 1 << r.IRQ_RECORD_READY)
    await env.cycles(40)
    await strobed(env, r.IRQ_STATUS, 0xFF, 0x2)
    await registers.read(r.IRQ_STATUS)
    await registers.drain_records()
    await registers.write(r.IRQ_STATUS, 1 << r.IRQ_RECORD_READY)
    await env.cycles(40)
    await registers.read(r.IRQ_STATUS)
    await finish(env)
