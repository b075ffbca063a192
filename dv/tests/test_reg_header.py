# =============================================================================
# test_reg_header.py : C register header against the RTL packages
# =============================================================================

import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "include" / "sps_regs.h"
REG_PKG = ROOT / "rtl" / "pkg" / "sps_reg_pkg.sv"
PKG = ROOT / "rtl" / "pkg" / "sps_pkg.sv"

# Enumerations that software numbers by
HEADER_ENUMS = ["rx_counter_e", "flow_leg_counter_e", "flow_counter_e", "global_counter_e",
                "cnt_group_e", "irq_bit_e"]

# Sizes of the shared package that the header repeats
HEADER_SIZES = ["NUM_LEGS", "NUM_FLOWS", "LK_WAYS", "LK_DEPTH", "LK_STAGE_DEPTH", "CNT_W",
                "NUM_IRQ", "NUM_LEG_COUNTERS", "NUM_FLOW_LEG_COUNTERS", "NUM_FLOW_COUNTERS",
                "NUM_GLOBAL_COUNTERS"]

# FLOW_PARAM layout of the register map: register, field, bit, width, member,
# member bit
FLOW_PARAM_FIELDS = [
    (0, "RING_BASE", 0, 14, "ring_base", 0),
    (0, "RING_LOG2", 16, 4, "ring_log", 0),
    (0, "CLASS_TWO", 24, 1, "class_two", 0),
    (0, "VLAN_EN", 25, 1, "vlan_en", 0),
    (1, "TICK_LO", 0, 32, "tick", 0),
    (2, "TICK_HI", 0, 24, "tick", 32),
    (3, "DELAY", 0, 30, "delay", 0),
    (4, "RATE_X_LO", 0, 32, "rate_x", 0),
    (5, "RATE_X_HI", 0, 14, "rate_x", 32),
    (6, "RATE_T_LO", 0, 32, "rate_t", 0),
    (7, "RATE_T_HI", 0, 14, "rate_t", 32),
    (8, "TAU", 0, 32, "tau", 0),
    (9, "NOMINAL_LEN", 0, 12, "nominal_len", 0),
    (9, "VLAN_PCP", 16, 3, "vlan_pcp", 0),
    (9, "VLAN_VID", 20, 12, "vlan_vid", 0),
    (10, "DST_MAC_LO", 0, 32, "dst_mac", 0),
    (11, "DST_MAC_HI", 0, 16, "dst_mac", 32),
    (11, "SRC_MAC_LO", 16, 16, "src_mac", 0),
    (12, "SRC_MAC_HI", 0, 32, "src_mac", 16),
    (13, "SRC_IP", 0, 32, "src_ip", 0),
    (14, "DST_IP", 0, 32, "dst_ip", 0),
    (15, "SRC_PORT", 0, 16, "src_port", 0),
    (15, "DST_PORT", 16, 16, "dst_port", 0),
    (16, "SSRC", 0, 32, "ssrc", 0),
    (17, "DSCP", 0, 6, "dscp", 0),
]


# =============================================================================
# SystemVerilog package parsing
# =============================================================================

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def sv_value(expression, names):
    """Value of a constant expression of sized literals and known names."""
    def literal(match):
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(1).lower()]
        return str(int(match.group(2).replace("_", ""), base))

    text = re.sub(r"\d*'[sS]?([hHdDbBoO])([0-9a-fA-F_]+)", literal, expression)
    text = re.sub(r"(?<![\w'])(\d[\d_]*)", lambda m: m.group(1).replace("_", ""), text)
    text = text.replace("/", "//")
    return int(eval(text, {"__builtins__": {}}, dict(names)))


def parse_localparams(text, names):
    pattern = re.compile(
        r"localparam\s+(?:int\s+unsigned|int|logic(?:\s*\[[^\]]*\])?)\s+(\w+)\s*=\s*([^;]+);")
    values = {}
    for name, expression in pattern.findall(strip_comments(text)):
        values[name] = sv_value(expression, {**names, **values})
    return values


def parse_enums(text, names):
    """Items and widths of every enumeration."""
    pattern = re.compile(r"typedef\s+enum\s+([^{]*)\{([^}]*)\}\s*(\w+)\s*;")
    items = {}
    widths = {}
    for base, body, name in pattern.findall(strip_comments(text)):
        widths[name] = type_width(base.strip(), names, {})
        items[name] = {}
        for entry in body.split(","):
            item, _, value = entry.partition("=")
            items[name][item.strip()] = sv_value(value.strip(), names)
    return items, widths


def type_width(declaration, names, types):
    declaration = declaration.strip()
    if declaration.startswith("int"):
        return 32
    match = re.fullmatch(r"logic\s*\[([^:\]]+):([^\]]+)\]", declaration)
    if match:
        return sv_value(match.group(1), names) - sv_value(match.group(2), names) + 1
    if declaration == "logic":
        return 1
    return types[declaration]


def parse_structs(text, names, types):
    """Member widths of every packed structure, in declaration order."""
    pattern = re.compile(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;")
    members = {}
    for body, name in pattern.findall(strip_comments(text)):
        members[name] = {}
        for line in body.split(";"):
            match = re.fullmatch(r"\s*(\w+(?:\s*\[[^\]]*\])?)\s+(\w+)\s*", line)
            if match:
                members[name][match.group(2)] = type_width(match.group(1), names, types)
        types[name] = sum(members[name].values())
    return members


@pytest.fixture(scope="module")
def rtl():
    pkg_text = PKG.read_text()
    sizes = parse_localparams(pkg_text, {})
    enums, enum_widths = parse_enums(pkg_text, sizes)
    types = dict(enum_widths)
    structs = parse_structs(pkg_text, sizes, types)
    registers = parse_localparams(REG_PKG.read_text(), sizes)
    return {"sizes": sizes, "enums": enums, "structs": structs, "registers": registers}


# =============================================================================
# Header values through the C compiler
# =============================================================================

CALLS = {
    "SPS_REG_FLOW_PARAM": [(number,) for number in range(18)],
    "SPS_CNT_SEL": [(3, 5, 1, 300), (1, 8, 0, 511), (2, 15, 1, 0)],
}


@pytest.fixture(scope="module")
def header(tmp_path_factory):
    compiler = shutil.which("gcc")
    assert compiler, "gcc is needed to check the register header"
    text = HEADER.read_text()
    defines = re.findall(r"^#define\s+(SPS_\w+)(\()?", text, flags=re.M)
    objects = [name for name, call in defines if not call and name != "SPS_REGS_H"]
    functions = [name for name, call in defines if call]
    assert set(functions) == set(CALLS), "function-like macros without a check"

    lines = ['#include <stdio.h>', '#include "sps_regs.h"', "int main(void) {"]
    for name in objects:
        lines.append(f'  printf("{name} %llu\\n", (unsigned long long)({name}));')
    for name, calls in CALLS.items():
        for args in calls:
            label = name + "(" + ",".join(str(arg) for arg in args) + ")"
            argument_list = ", ".join(str(arg) for arg in args)
            lines.append(f'  printf("{label} %llu\\n", '
                         f'(unsigned long long)({name}({argument_list})));')
    lines += ["  return 0;", "}"]

    build = tmp_path_factory.mktemp("reg_header")
    source = build / "print_regs.c"
    program = build / "print_regs"
    source.write_text("\n".join(lines) + "\n")
    subprocess.run([compiler, "-std=c99", "-O2", "-Wall", "-Wextra", "-Werror", "-pedantic",
                    "-I", str(HEADER.parent), "-o", str(program), str(source)], check=True)
    output = subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.split()
        values[name] = int(value)
    return values


def width(mask):
    assert mask, "empty mask"
    low = (mask & -mask).bit_length() - 1
    field = mask >> low
    assert field & (field + 1) == 0, f"mask 0x{mask:08x} is not contiguous"
    return field.bit_length()


def lowest(mask):
    return (mask & -mask).bit_length() - 1


# =============================================================================
# Checks
# =============================================================================

def test_register_package(rtl, header):
    """Every address, code, bit and reset value of the register package."""
    for name, value in rtl["registers"].items():
        assert header.get(f"SPS_{name}") == value, name


def test_counter_and_interrupt_numbers(rtl, header):
    for enum in HEADER_ENUMS:
        for name, value in rtl["enums"][enum].items():
            assert header.get(f"SPS_{name}") == value, name
    for name in HEADER_SIZES:
        assert header.get(f"SPS_{name}") == rtl["sizes"][name], name


def test_register_offsets(header):
    offsets = {name: value for name, value in header.items()
               if name.startswith("SPS_REG_") and "(" not in name}
    assert len(set(offsets.values())) == len(offsets), "two registers share an offset"
    for name, value in offsets.items():
        assert value % 4 == 0 and value < 0x10000, name
    flow_params = {header[f"SPS_REG_FLOW_PARAM({number})"]
                   for number in range(header["SPS_NUM_FLOW_PARAM_REGS"])}
    others = {value for name, value in offsets.items() if name != "SPS_REG_FLOW_PARAM0"}
    assert len(flow_params) == header["SPS_NUM_FLOW_PARAM_REGS"]
    assert not flow_params & others


def test_field_widths(rtl, header):
    """Field masks match the widths of the fields they carry."""
    sizes = rtl["sizes"]
    structs = rtl["structs"]
    registers = rtl["registers"]
    for name, value in header.items():
        if name.endswith("_MASK") and not name.startswith("SPS_REG_"):
            width(value)
            shift = name[:-len("_MASK")] + "_SHIFT"
            if shift in header:
                assert lowest(value) == header[shift], name

    # Single bits named by their bit numbers
    for stem in ("CTRL_RX_ENABLE", "STATUS_INIT_DONE", "FLOW_ST_ENABLED", "FLOW_ST_BUSY",
                 "FLOW_ST_PENDING", "FLOW_ST_REFUSED", "LK_ST_BUSY", "LK_ST_FULL"):
        assert header[f"SPS_{stem}_MASK"] == 1 << registers[stem], stem
    assert lowest(header["SPS_LK_ST_COUNT_MASK"]) == registers["LK_ST_COUNT_LSB"]
    assert width(header["SPS_LK_ST_COUNT_MASK"]) == sizes["LK_STAGE_DEPTH"].bit_length()

    config = structs["global_cfg_t"]
    assert header["SPS_BUF_BASE_LO_SHIFT"] == sizes["SLOT_SHIFT"]
    assert width(header["SPS_BUF_BASE_LO_MASK"]) == 32 - sizes["SLOT_SHIFT"]
    assert width(header["SPS_BUF_BASE_HI_MASK"]) == config["buf_base"] - 32
    assert width(header["SPS_PORT_RATE_HI_MASK"]) == config["port_rate"] - 32
    assert width(header["SPS_PORT_OVERHEAD_MASK"]) == config["port_overhead"]
    assert width(header["SPS_EGRESS_LATENCY_MASK"]) == config["egress_latency"]
    assert width(header["SPS_RESYNC_K_MASK"]) == config["resync_k"]
    assert width(header["SPS_IRQ_ALL_MASK"]) == sizes["NUM_IRQ"]
    assert width(header["SPS_FLOW_SEL_FLOW_MASK"]) == sizes["FLOW_W"]

    stage = structs["lk_stage_t"]
    entry = structs["lk_entry_t"]
    assert (32 + width(header["SPS_LK_KEY_PORT_PORT_MASK"])
            + width(header["SPS_LK_KEY_PORT_LEG_MASK"])) == entry["key"]
    assert width(header["SPS_LK_ENTRY_INDEX_MASK"]) == stage["index"]
    assert width(header["SPS_LK_ENTRY_WAY_MASK"]) == stage["way"]
    assert width(header["SPS_LK_ENTRY_VALID_MASK"]) == entry["valid"]
    assert width(header["SPS_LK_ENTRY_FLOW_MASK"]) == entry["flow"]
    assert width(header["SPS_LK_HASH_INDEX_MASK"]) == sizes["LK_INDEX_W"]
    assert header["SPS_LK_HASH_HIGH_SHIFT"] >= sizes["LK_INDEX_W"]

    request = structs["cnt_request_t"]
    for field in ("index", "leg", "flow", "group"):
        assert width(header[f"SPS_CNT_SEL_{field.upper()}_MASK"]) == request[field], field
    assert width(header["SPS_CNT_DATA_HI_MASK"]) == sizes["CNT_W"] - 32
    assert width(header["SPS_CNT_STATUS_BUSY_MASK"]) == 1


def test_flow_param_layout(rtl, header):
    """FLOW_PARAM fields sit where the map puts them and cover every parameter bit."""
    members = rtl["structs"]["flow_params_t"]
    covered = {name: 0 for name in members}
    used = [0] * header["SPS_NUM_FLOW_PARAM_REGS"]
    for register, field, bit, bits, member, member_bit in FLOW_PARAM_FIELDS:
        mask = header[f"SPS_FLOW_PARAM{register}_{field}_MASK"]
        assert header[f"SPS_FLOW_PARAM{register}_{field}_SHIFT"] == bit, field
        assert mask == ((1 << bits) - 1) << bit, field
        assert not used[register] & mask, field
        used[register] |= mask
        part = ((1 << bits) - 1) << member_bit
        assert not covered[member] & part, field
        covered[member] |= part
    for name, bits in members.items():
        assert covered[name] == (1 << bits) - 1, name

    layout = {f"SPS_FLOW_PARAM{register}_{field}_{kind}"
              for register, field, *_ in FLOW_PARAM_FIELDS for kind in ("SHIFT", "MASK")}
    in_header = {name for name in header if re.match(r"SPS_FLOW_PARAM\d+_", name)}
    assert in_header == layout


def test_macros(rtl, header):
    registers = rtl["registers"]
    for number in range(registers["NUM_FLOW_PARAM_REGS"]):
        assert header[f"SPS_REG_FLOW_PARAM({number})"] == registers["REG_FLOW_PARAM0"] + 4 * number
    for group, index, leg, flow in CALLS["SPS_CNT_SEL"]:
        expected = ((index & 0xF) | (leg << 8) | ((flow & 0x1FF) << 16) | ((group & 3) << 28))
        assert header[f"SPS_CNT_SEL({group},{index},{leg},{flow})"] == expected


def test_every_macro_checked(rtl, header):
    """No definition in the header escapes the checks above."""
    checked = {f"SPS_{name}" for name in rtl["registers"]}
    checked |= {f"SPS_{name}" for enum in HEADER_ENUMS for name in rtl["enums"][enum]}
    checked |= {f"SPS_{name}" for name in HEADER_SIZES}
    checked |= {name for name in header if name.endswith(("_MASK", "_SHIFT"))}
    checked |= {name for name in header if "(" in name}
    assert set(header) - checked == set()
