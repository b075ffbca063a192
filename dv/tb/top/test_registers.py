# =============================================================================
# test_registers.py : register reset values, access rules and commands
# =============================================================================

import cocotb

from env import WARM_UP_FRAME, Env, Registers
from sps_model import params as p
from sps_model.counters import Group, Rx, cnt_sel
from sps_model.lookup import h3_index
from sps_model.parser import lookup_key

SLVERR = 2


def writable(register):
    return register.access in ("RW", "W1C")


@cocotb.test()
async def reset_values_and_access(dut):
    """Every register's reset value, write mask and access type."""
    env = Env(dut)
    await env.start()
    registers = Registers(env)
    errors = []

    # Reset values before any write
    for register in p.REGISTERS:
        value, resp = await registers.read(register.address)
        if resp != 0:
            errors.append(f"{register.name}: read answered {resp}")
        if register.reset is not None and register.name != "STATUS" and value != register.reset:
            errors.append(f"{register.name}: reset {value:#x} instead of {register.reset:#x}")

    # Writes of all ones and all zeros
    await registers.wait_init()
    for register in p.REGISTERS:
        if register.access not in ("RW", "RO"):
            continue
        before, _ = await registers.read(register.address)
        if register.name == "CTRL":
            continue
        resp = await registers.write(register.address, 0xFFFFFFFF)
        after, _ = await registers.read(register.address)
        expected = register.mask if register.access == "RW" else before
        if resp != 0 or after != expected:
            errors.append(f"{register.name}: ones wrote {after:#x} (resp {resp}), expected {expected:#x}")
        if register.access == "RW":
            await registers.write(register.address, 0)
            after, _ = await registers.read(register.address)
            if after != 0:
                errors.append(f"{register.name}: zeros read back {after:#x}")
            await registers.write(register.address, register.reset)

    # Byte strobes replace only the selected bytes
    await registers.write(p.REGISTER_BY_NAME["STALE_WINDOW"].address, 0x11223344)
    await registers.write(p.REGISTER_BY_NAME["STALE_WINDOW"].address, 0xAABBCCDD, strobes=0b0100)
    value, _ = await registers.read(p.REGISTER_BY_NAME["STALE_WINDOW"].address)
    if value != 0x11BB3344:
        errors.append(f"STALE_WINDOW strobed write gave {value:#x}")

    # Write-only registers read 0
    for name in ("FLOW_CMD", "LK_CMD", "CNT_CMD"):
        value, resp = await registers.read(p.REGISTER_BY_NAME[name].address)
        if value != 0 or resp != 0:
            errors.append(f"{name}: read {value:#x} resp {resp}")

    # Unmapped offsets answer SLVERR and read 0
    for address in (0x038, 0x03C, 0x048, 0x10C, 0x188, 0x228, 0x314, 0xFFFC):
        value, resp = await registers.read(address)
        if resp != SLVERR or value != 0:
            errors.append(f"unmapped {address:#x}: read {value:#x} resp {resp}")
        resp = await registers.write(address, 0x12345678)
        if resp != SLVERR:
            errors.append(f"unmapped {address:#x}: write resp {resp}")

    assert not errors, "; ".join(errors)


@cocotb.test()
async def interrupt_mask_and_clear(dut):
    env = Env(dut)
    await env.start()
    registers = Registers(env)
    await registers.wait_init()

    # A refused command sets CFG_REFUSED
    await registers.set("FLOW_SEL", 3)
    await registers.set("FLOW_CMD", p.FLOW_DISABLE)
    await env.wait_cycles(20)
    status = await registers.get("IRQ_STATUS")
    assert status & (1 << p.IRQ_CFG_REFUSED), f"IRQ_STATUS {status:#x}"
    assert await registers.flow_status(3) & 8
    assert not int(dut.irq_o.value)
    await registers.set("IRQ_MASK", 1 << p.IRQ_CFG_REFUSED)
    await env.wait_cycles(2)
    assert int(dut.irq_o.value)
    await registers.set("IRQ_STATUS", 1 << p.IRQ_CFG_REFUSED)
    await env.wait_cycles(2)
    assert not int(dut.irq_o.value)
    assert not await registers.get("IRQ_STATUS") & (1 << p.IRQ_CFG_REFUSED)


@cocotb.test()
async def flow_commands(dut):
    """WRITE, READ, ENABLE and DISABLE with their refusals."""
    env = Env(dut)
    await env.start()
    registers = Registers(env)

    # Commands before INIT_DONE are refused
    await registers.set("FLOW_SEL", 1)
    await registers.set("FLOW_CMD", p.FLOW_ENABLE)
    if not await registers.get("STATUS") & 1:
        assert await registers.get("FLOW_STATUS") & 8, "command before INIT_DONE not refused"
    await registers.wait_init()

    params = p.FlowParams(ring_base=64, ring_log=6, class_two=1, vlan_en=1, tick=(1 << 55) | 77,
                          delay=(1 << 29) + 5, rate_x=(1 << 45) | 3, rate_t=(1 << 44) | 9,
                          tau=0xFFFFFFFF, nominal_len=0xABC, vlan_pcp=5, vlan_vid=0x123,
                          dst_mac=0x0123456789AB, src_mac=0xBA9876543210, src_ip=0x0A000001,
                          dst_ip=0xEF000001, src_port=0x1234, dst_port=0x4321, ssrc=0xDEADBEEF,
                          dscp=0x2E)
    await registers.write_params(1, params)
    for index in range(18):
        await registers.set(f"FLOW_PARAM{index}", 0)
    readback = await registers.read_params(1)
    assert readback == params.to_regs(), f"{readback} != {params.to_regs()}"

    status = await registers.flow_command(1, p.FLOW_ENABLE)
    assert status & 1
    await registers.flow_command(1, p.FLOW_ENABLE, expect_refused=True)
    await registers.flow_command(1, p.FLOW_WRITE, expect_refused=True)
    await registers.flow_command(1, p.FLOW_DISABLE)
    assert await registers.wait_idle(1)
    await registers.flow_command(1, p.FLOW_DISABLE, expect_refused=True)
    assert (await registers.flow_status(1)) & 3 == 0
    irq = await registers.get("IRQ_STATUS")
    assert irq & (1 << p.IRQ_FLOW_DRAINED), f"FLOW_DRAINED not set, IRQ_STATUS {irq:#x}"

    # Any other code is refused
    await registers.set("FLOW_SEL", 1)
    await registers.set("FLOW_CMD", 7)
    assert await registers.get("FLOW_STATUS") & 8
    await registers.flow_command(1, p.FLOW_READ)
    assert not await registers.get("FLOW_STATUS") & 8


@cocotb.test()
async def lookup_registers(dut):
    """Live hashes, stage limit, commit, read back and clear."""
    env = Env(dut)
    await env.start()
    registers = Registers(env)
    await registers.wait_init()
    rows = env.table.rows
    for leg, ip, port in ((0, 0, 0), (1, 0xEF010203, 5004), (0, 0xFFFFFFFF, 0xFFFF), (1, 0x12345678, 1)):
        await registers.set("LK_KEY_IP", ip)
        await registers.set("LK_KEY_PORT", port | leg << 16)
        key = lookup_key(leg, ip, port)
        hash01 = await registers.get("LK_HASH01")
        hash23 = await registers.get("LK_HASH23")
        want = [h3_index(key, rows[way]) for way in range(4)]
        assert hash01 == want[0] | want[1] << 16, f"LK_HASH01 {hash01:#x} for {want}"
        assert hash23 == want[2] | want[3] << 16, f"LK_HASH23 {hash23:#x} for {want}"

    # Stage up to eight, the ninth is refused
    from sps_model.lookup import StageWrite
    writes = [StageWrite(index % 4, 100 + index, 1, lookup_key(0, 0xEF000000 + index, 7), index)
              for index in range(9)]
    for index, write in enumerate(writes):
        await registers.stage(write)
        status = await registers.get("LK_STATUS")
        refused = await registers.get("FLOW_STATUS") & 8
        if index < 8:
            assert status & 0xF == index + 1 and not refused, f"stage {index}: {status:#x}"
        else:
            assert refused and status & (1 << 9), f"ninth stage: {status:#x}"
    await registers.set("LK_CMD", p.LK_CLEAR)
    assert await registers.get("LK_STATUS") & 0xF == 0

    # Commit and read back
    await registers.commit(writes[:3])
    for write in writes[:3]:
        await registers.set("LK_ENTRY", write.entry_reg)
        await registers.set("LK_CMD", p.LK_READ)
        for _ in range(100):
            if not await registers.get("LK_STATUS") & (1 << 8):
                break
        assert await registers.get("LK_RD_KEY_IP") == write.key_ip
        assert await registers.get("LK_RD_KEY_PORT") == write.key_port
        assert await registers.get("LK_RD_ENTRY") == (1 << 16 | write.flow << 20)


@cocotb.test()
async def write_strobe_rules(dut):
    """Strobes pick the bytes written, the IRQ_STATUS bits cleared and whether a command acts."""
    env = Env(dut)
    await env.start()
    registers = Registers(env)
    await registers.wait_init()
    errors = []

    async def expect(name, wanted, text):
        value = await registers.get(name)
        if value != wanted:
            errors.append(f"{text}: {name} {value:#x}, expected {wanted:#x}")

    # Read-write registers, any pattern of strobes
    for name in ("STALE_WINDOW", "LEG_HOLDOFF", "MAP_LIMIT"):
        address = p.REGISTER_BY_NAME[name].address
        await registers.set(name, 0x11223344)
        value = 0x11223344
        for strobes, data in ((0b0101, 0xAABBCCDD), (0b1010, 0x55667788), (0b0000, 0xFFFFFFFF),
                              (0b1001, 0x0F0000F0), (0b0110, 0x00ABCD00)):
            resp = await registers.write_strobed(address, data, strobes)
            mask = sum(0xFF << 8 * lane for lane in range(4) if strobes >> lane & 1)
            value = (value & ~mask | data & mask) & 0xFFFFFFFF
            if resp != 0:
                errors.append(f"{name}: strobes {strobes:04b} answered {resp}")
            await expect(name, value, f"strobes {strobes:04b}")

    # Address bits 1:0 and the protection bits are ignored
    address = p.REGISTER_BY_NAME["STALE_WINDOW"].address
    for low, prot in ((1, 7), (2, 2), (3, 5)):
        resp = await registers.write_strobed(address + low, 0x0A0B0C00 + low, 0xF, prot=prot)
        if resp != 0:
            errors.append(f"STALE_WINDOW at +{low} answered {resp}")
        await expect("STALE_WINDOW", 0x0A0B0C00 + low, f"write at offset +{low}, prot {prot}")

    # Only the field bits of a register with a narrow field are kept
    await registers.write_strobed(p.REGISTER_BY_NAME["RESYNC_K"].address, 0xFFFFFF05, 0b1110)
    await expect("RESYNC_K", 2, "RESYNC_K with strobe 0 clear")
    await registers.write_strobed(p.REGISTER_BY_NAME["RESYNC_K"].address, 0xFFFFFF05, 0b0001)
    await expect("RESYNC_K", 5, "RESYNC_K with strobe 0")

    # Read-only registers ignore writes under any strobes
    for strobes in (0b0001, 0b1111, 0b0110):
        resp = await registers.write_strobed(p.REGISTER_BY_NAME["ID"].address, 0, strobes)
        if resp != 0:
            errors.append(f"ID write with strobes {strobes:04b} answered {resp}")
        await expect("ID", 0x53505331, f"ID write with strobes {strobes:04b}")

    # FLOW_CMD acts only with strobe 0: a DISABLE of a disabled flow is refused
    await registers.set("FLOW_SEL", 2)
    await registers.set("IRQ_STATUS", 0xFF)
    resp = await registers.write_strobed(p.REGISTER_BY_NAME["FLOW_CMD"].address,
                                         p.FLOW_DISABLE * 0x01010101, 0b1110)
    await env.wait_cycles(20)
    await expect("FLOW_STATUS", 0, "FLOW_CMD DISABLE without strobe 0")
    await expect("IRQ_STATUS", 0, "FLOW_CMD DISABLE without strobe 0")
    await registers.write_strobed(p.REGISTER_BY_NAME["FLOW_CMD"].address, p.FLOW_DISABLE, 0b0001)
    await env.wait_cycles(20)
    await expect("FLOW_STATUS", 8, "FLOW_CMD DISABLE with strobe 0 alone")

    # IRQ_STATUS bits are cleared only under strobe 0
    irq = await registers.get("IRQ_STATUS")
    if not irq & 1 << p.IRQ_CFG_REFUSED:
        errors.append(f"CFG_REFUSED not set by a refused command, IRQ_STATUS {irq:#x}")
    await registers.write_strobed(p.REGISTER_BY_NAME["IRQ_STATUS"].address, 0xFFFFFFFF, 0b1110)
    await expect("IRQ_STATUS", irq, "IRQ_STATUS ones without strobe 0")
    await registers.write_strobed(p.REGISTER_BY_NAME["IRQ_STATUS"].address, 0xFFFFFFFF, 0b0001)
    await expect("IRQ_STATUS", 0, "IRQ_STATUS ones with strobe 0")

    # LK_CMD STAGE acts only with strobe 0
    await registers.set("LK_KEY_IP", 0xEF000001)
    await registers.set("LK_KEY_PORT", 5004)
    await registers.set("LK_ENTRY", 1 << 16 | 3 << 20)
    await registers.write_strobed(p.REGISTER_BY_NAME["LK_CMD"].address,
                                  p.LK_STAGE * 0x01010101, 0b1110)
    await expect("LK_STATUS", 0, "LK_CMD STAGE without strobe 0")
    await registers.write_strobed(p.REGISTER_BY_NAME["LK_CMD"].address, p.LK_STAGE, 0b0001)
    await expect("LK_STATUS", 1, "LK_CMD STAGE with strobe 0")
    await registers.set("LK_CMD", p.LK_CLEAR)

    # CNT_CMD READ_CLEAR acts only with strobe 0, on a frame that arrived before RX_ENABLE
    await env.play([(env.cycle + 2, 0, WARM_UP_FRAME, False),
                    (env.cycle + 20, 0, WARM_UP_FRAME, False)])
    await env.wait_cycles(50)
    await registers.set("CNT_SEL", cnt_sel(Group.LEG, Rx.NOT_READY, 0))
    await registers.write_strobed(p.REGISTER_BY_NAME["CNT_CMD"].address,
                                  p.CNT_READ_CLEAR * 0x01010101, 0b1110)
    await env.wait_cycles(20)
    await expect("CNT_DATA_LO", 0, "CNT_CMD READ_CLEAR without strobe 0")
    await registers.write_strobed(p.REGISTER_BY_NAME["CNT_CMD"].address, p.CNT_READ_CLEAR, 0b0001)
    await env.wait_cycles(20)
    await expect("CNT_DATA_LO", 2, "CNT_CMD READ_CLEAR with strobe 0")
    if await registers.counter(Group.LEG, Rx.NOT_READY, 0) != 0:
        errors.append("RXC_NOT_READY not cleared by READ_CLEAR")

    # Unmapped offsets answer SLVERR under any strobes
    for strobes in (0b0000, 0b0001, 0b1000):
        resp = await registers.write_strobed(0x038, 0x12345678, strobes)
        if resp != SLVERR:
            errors.append(f"unmapped 0x038 with strobes {strobes:04b} answered {resp}")

    assert not errors, "; ".join(errors)
