# =============================================================================
# test_ptp_reg_header.py : PTP core register header against its packages
# =============================================================================

import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "include" / "sps_ptp_regs.h"
REG_PKG = ROOT / "rtl" / "ptp" / "sps_ptp_reg_pkg.sv"
PKG = ROOT / "rtl" / "ptp" / "sps_ptp_pkg.sv"

# Enumerations of the register package and of the core package that
# software numbers by
REG_ENUMS = ["ptp_port_counter_e", "ptp_core_counter_e"]
PKG_ENUMS = ["ptp_clock_cmd_e", "ptp_servo_state_e", "ptp_source_e"]

# Sizes of the core package that the header repeats
PKG_SIZES = ["MAX_PORTS", "EXT_INPUTS", "SOURCE_QUEUE_DEPTH", "RECORD_QUEUE_DEPTH",
             "RECORD_WORDS", "FREQ_MAX_LIMIT", "NS_PER_SEC"]

# Bit numbers of the register package, each with a mask in the header
SINGLE_BITS = ["PORT_CTRL_RX_ENABLE", "PORT_CTRL_TX_ENABLE", "PORT_CTRL_ETHERNET",
               "PORT_CTRL_UDP_IPV4", "PORT_CTRL_ONE_STEP", "SERVO_CTRL_ENABLE",
               "SERVO_CTRL_STEP_IN_LOCK", "PEROUT_CTRL_ARM", "PEROUT_CTRL_DISARM",
               "PEROUT_CTRL_ARMED", "SERVO_STATUS_LOADED", "RECORD_VALID"]


def header_name(name):
    """Header macro of a package name: PREG_X is SPS_PTP_REG_X."""
    if name.startswith("PREG_"):
        return "SPS_PTP_REG_" + name[len("PREG_"):]
    if name.startswith("PTP_"):
        return "SPS_PTP_" + name[len("PTP_"):]
    return "SPS_PTP_" + name


# =============================================================================
# SystemVerilog package parsing
# =============================================================================

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def literal_value(match):
    base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2).lower()]
    return int(match.group(3).replace("_", ""), base)


LITERAL = re.compile(r"(\d*)'[sS]?([hHdDbBoO])([0-9a-fA-F_]+)")


def sv_value(expression, names):
    """Value of a constant expression of literals, casts, concatenations and
    known names. A $bits() or an unknown name raises KeyError."""
    expression = expression.strip()
    if "$bits" in expression:
        raise KeyError(expression)
    if expression.startswith("{") and expression.endswith("}"):
        value = 0
        for part in expression[1:-1].split(","):
            match = LITERAL.fullmatch(part.strip())
            if not match or not match.group(1):
                raise KeyError(part)
            width = int(match.group(1))
            value = (value << width) | (literal_value(match) & ((1 << width) - 1))
        return value

    def cast(width, value):
        return value & ((1 << width) - 1)

    text = LITERAL.sub(lambda match: str(literal_value(match)), expression)
    text = re.sub(r"(\w+)'\(", r"_cast(\1, ", text)
    text = re.sub(r"(?<![\w'])(\d[\d_]*)", lambda match: match.group(1).replace("_", ""), text)
    text = text.replace("/", "//")
    scope = {"_cast": cast, **names}
    for word in re.findall(r"[A-Za-z_]\w*", text):
        if word not in scope:
            raise KeyError(word)
    return int(eval(text, {"__builtins__": {}}, scope))


def parse_localparams(text, names):
    pattern = re.compile(r"localparam\s+(?:int\s+unsigned|int|logic(?:\s*\[[^\]]*\])?)"
                         r"\s+(\w+)\s*=\s*([^;]+);")
    values = {}
    for name, expression in pattern.findall(strip_comments(text)):
        try:
            values[name] = sv_value(expression, {**names, **values})
        except KeyError:
            pass
    return values


def type_width(declaration, names, types):
    match = re.fullmatch(r"(\w+)((?:\s*\[[^\]]+\])*)", declaration.strip())
    base, dimensions = match.group(1), match.group(2)
    width = 1 if base == "logic" else types[base]
    for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", dimensions):
        width *= sv_value(high, names) - sv_value(low, names) + 1
    return width


def parse_enums(text, names, types):
    pattern = re.compile(r"typedef\s+enum\s+([^{]*)\{([^}]*)\}\s*(\w+)\s*;")
    items = {}
    for base, body, name in pattern.findall(strip_comments(text)):
        types[name] = type_width(base, names, types)
        items[name] = {}
        for entry in body.split(","):
            item, _, value = entry.partition("=")
            items[name][item.strip()] = sv_value(value, names)
    return items


def parse_structs(text, names, types):
    """Member widths of every packed structure, in declaration order."""
    pattern = re.compile(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;")
    members = {}
    for body, name in pattern.findall(strip_comments(text)):
        members[name] = {}
        for line in body.split(";"):
            match = re.fullmatch(r"\s*(\w+(?:\s*\[[^\]]*\])*)\s+(\w+)\s*", line)
            if match:
                members[name][match.group(2)] = type_width(match.group(1), names, types)
        types[name] = sum(members[name].values())
    return members


@pytest.fixture(scope="module")
def rtl():
    pkg_text = strip_comments(PKG.read_text())
    sizes = parse_localparams(pkg_text, {})
    types = {}
    # Enumerations and structures interleave, so each is read in file order
    enums = {}
    structs = {}
    for block in re.finditer(r"typedef\s+(enum|struct)[^{]*\{[^}]*\}\s*\w+\s*;", pkg_text):
        if block.group(1) == "enum":
            enums.update(parse_enums(block.group(0), sizes, types))
        else:
            structs.update(parse_structs(block.group(0), sizes, types))
    reg_text = REG_PKG.read_text()
    registers = parse_localparams(reg_text, sizes)
    reg_enums = parse_enums(reg_text, sizes, {})
    return {"sizes": sizes, "enums": enums, "structs": structs, "types": types,
            "registers": registers, "reg_enums": reg_enums}


# =============================================================================
# Header values through the C compiler
# =============================================================================

CALLS = {
    "SPS_PTP_REG_PORT": [(0, 0x0), (3, 0x4), (7, 0x10)],
    "SPS_PTP_REG_RECORD_WORD": [(word,) for word in range(8)],
    "SPS_PTP_REG_PORT_COUNTER": [(0, 0), (2, 7), (7, 12)],
    "SPS_PTP_REG_CORE_COUNTER": [(0,), (5,), (19,)],
}


@pytest.fixture(scope="module")
def header(tmp_path_factory):
    compiler = shutil.which("gcc")
    assert compiler, "gcc is needed to check the register header"
    text = HEADER.read_text()
    defines = re.findall(r"^#define\s+(SPS_PTP_\w+)(\()?", text, flags=re.M)
    objects = [name for name, call in defines if not call and name != "SPS_PTP_REGS_H"]
    functions = [name for name, call in defines if call]
    assert set(functions) == set(CALLS), "function-like macros without a check"

    lines = ["#include <stdio.h>", '#include "sps_ptp_regs.h"', "int main(void) {"]
    for name in objects:
        lines.append(f'  printf("{name} %llu\\n", (unsigned long long)({name}));')
    for name, calls in CALLS.items():
        for args in calls:
            label = name + "(" + ",".join(str(arg) for arg in args) + ")"
            argument_list = ", ".join(str(arg) for arg in args)
            lines.append(f'  printf("{label} %llu\\n", '
                         f'(unsigned long long)({name}({argument_list})));')
    lines += ["  return 0;", "}"]

    build = tmp_path_factory.mktemp("ptp_reg_header")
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
    """Every address, field position, size and reset value of the register package."""
    for name, value in rtl["registers"].items():
        assert header.get(header_name(name)) == value, name


def test_enumerations(rtl, header):
    """Counter indices, clock commands, servo states and record sources."""
    for enum in REG_ENUMS:
        for name, value in rtl["reg_enums"][enum].items():
            assert header.get(header_name(name)) == value, name
    for enum in PKG_ENUMS:
        for name, value in rtl["enums"][enum].items():
            assert header.get(header_name(name)) == value, name
    assert len(rtl["reg_enums"]["ptp_port_counter_e"]) == rtl["registers"]["PORT_COUNTERS"]
    assert len(rtl["reg_enums"]["ptp_core_counter_e"]) == rtl["registers"]["CORE_COUNTERS"]


def test_sizes_and_reset_values(rtl, header):
    sizes = rtl["sizes"]
    for name in PKG_SIZES:
        assert header.get(header_name(name)) == sizes[name], name
    nominal = sizes["NOMINAL_INC_RESET"]
    assert header["SPS_PTP_NOMINAL_INC_HI_RESET"] == nominal >> 32
    assert header["SPS_PTP_NOMINAL_INC_LO_RESET"] == nominal & 0xFFFF_FFFF
    assert header["SPS_PTP_FREQ_MAX_RESET"] <= header["SPS_PTP_FREQ_MAX_LIMIT"]


def test_register_offsets(rtl, header):
    """Registers are word aligned, unique and clear of the port, record and
    counter ranges."""
    registers = rtl["registers"]
    sizes = rtl["sizes"]
    ports = sizes["MAX_PORTS"]
    fixed = {name: value for name, value in header.items()
             if name.startswith("SPS_PTP_REG_") and "(" not in name
             and not name.startswith(("SPS_PTP_REG_PORT_", "SPS_PTP_REG_COUNTER_BASE",
                                      "SPS_PTP_REG_CORE_COUNTER_BASE"))}
    assert len(set(fixed.values())) == len(fixed), "two registers share an offset"
    for name, value in fixed.items():
        assert value % 4 == 0 and value < 0x10000, name

    port_offsets = [registers[name] for name in registers
                    if name.startswith("PREG_PORT_") and name not in ("PREG_PORT_BASE",
                                                                     "PREG_PORT_STRIDE")]
    assert max(port_offsets) < registers["PREG_PORT_STRIDE"]
    port_range = {registers["PREG_PORT_BASE"] + registers["PREG_PORT_STRIDE"] * port + offset
                  for port in range(ports) for offset in port_offsets}
    record_range = {registers["PREG_RECORD_WORD0"] + 4 * word
                    for word in range(sizes["RECORD_WORDS"])}
    counter_range = {registers["PREG_COUNTER_BASE"] + registers["PORT_COUNTER_STRIDE"] * port
                     + 4 * index for port in range(ports)
                     for index in range(registers["PORT_COUNTERS"])}
    core_range = {registers["PREG_CORE_COUNTER_BASE"] + 4 * index
                  for index in range(registers["CORE_COUNTERS"])}
    assert registers["PORT_COUNTERS"] * 4 <= registers["PORT_COUNTER_STRIDE"]
    assert max(counter_range) < registers["PREG_CORE_COUNTER_BASE"]
    ranges = [set(fixed.values()) - {registers["PREG_RECORD_WORD0"]}, port_range,
              record_range, counter_range, core_range]
    for first in range(len(ranges)):
        for second in range(first + 1, len(ranges)):
            assert not ranges[first] & ranges[second], (first, second)


def test_field_widths(rtl, header):
    """Field masks are contiguous, sit at their LSB and match the widths of
    the values they carry."""
    sizes = rtl["sizes"]
    structs = rtl["structs"]
    types = rtl["types"]
    registers = rtl["registers"]
    for name, value in header.items():
        if name.endswith("_MASK") and not name.startswith("SPS_PTP_REG_"):
            width(value)
            lsb = name[:-len("_MASK")] + "_LSB"
            if lsb in header:
                assert lowest(value) == header[lsb], name
    for name in SINGLE_BITS:
        assert header[header_name(name) + "_MASK"] == 1 << registers[name], name

    ts = structs["ptp_ts_t"]
    clock = structs["ptp_clock_cfg_t"]
    perout = structs["ptp_perout_cfg_t"]
    port = structs["ptp_port_cfg_t"]
    match = structs["ptp_match_cfg_t"]
    servo = structs["ptp_servo_cfg_t"]
    record = structs["ptp_record_t"]

    assert width(header["SPS_PTP_CONFIG_PORTS_MASK"]) == sizes["MAX_PORTS"].bit_length()
    assert width(header["SPS_PTP_IRQ_ALL_MASK"]) == registers["IRQ_BITS"]
    assert width(header["SPS_PTP_CLOCK_CMD_CODE_MASK"]) == types["ptp_clock_cmd_e"]
    assert 32 + width(header["SPS_PTP_SEC_HI_MASK"]) == ts["sec"] == perout["start_sec"]
    assert width(header["SPS_PTP_NS_MASK"]) == ts["ns"] == perout["start_ns"]
    assert 64 + width(header["SPS_PTP_SYS_HI_MASK"]) == sizes["SYS_W"]
    assert width(header["SPS_PTP_EPOCH_MASK"]) == sizes["EPOCH_W"]
    assert 32 + width(header["SPS_PTP_NOMINAL_INC_HI_MASK"]) == clock["nominal_inc"]
    assert width(header["SPS_PTP_FREQ_MAX_MASK"]) == clock["freq_max"]
    assert width(header["SPS_PTP_PPS_WIDTH_MASK"]) == clock["pps_width"]
    assert width(header["SPS_PTP_PEROUT_FRAC_NUM_MASK"]) == perout["period_num"]
    assert width(header["SPS_PTP_PEROUT_FRAC_DEN_MASK"]) == perout["period_den"]
    assert width(header["SPS_PTP_PEROUT_WIDTH_MASK"]) == perout["width"]
    assert perout["period_ns"] == 32
    assert width(header["SPS_PTP_EXT_CTRL_ENABLE_MASK"]) == sizes["EXT_INPUTS"]
    assert 32 + width(header["SPS_PTP_CORR_HI_MASK"]) == port["rx_correction"] == sizes["LAT_W"]
    assert width(header["SPS_PTP_SLAVE_PORT_MASK"]) == match["slave_port"]
    assert width(header["SPS_PTP_DOMAIN_MASK"]) == match["domain"]
    assert 64 + width(header["SPS_PTP_PORT_NUMBER_MASK"]) == match["parent_port"]
    assert width(header["SPS_PTP_SERVO_GAIN_MASK"]) == servo["kp"] == servo["ki"]
    assert width(header["SPS_PTP_SERVO_SHIFT_GAIN_MASK"]) == servo["gain_shift"]
    assert width(header["SPS_PTP_SERVO_SHIFT_FILTER_MASK"]) == servo["filter_shift"]
    assert width(header["SPS_PTP_LOCK_COUNT_MASK"]) == servo["lock_count"]
    assert width(header["SPS_PTP_SERVO_STATUS_STATE_MASK"]) == types["ptp_servo_state_e"]
    assert width(header["SPS_PTP_RECORD_SOURCE_MASK"]) == record["source"]
    assert width(header["SPS_PTP_RECORD_INDEX_MASK"]) == record["index"]
    assert width(header["SPS_PTP_RECORD_DOMAIN_MASK"]) == record["domain"]
    assert width(header["SPS_PTP_RECORD_MSG_TYPE_MASK"]) == record["msg_type"]
    assert width(header["SPS_PTP_RECORD_SEQ_ID_MASK"]) == record["seq_id"]
    assert 64 + width(header["SPS_PTP_RECORD_PORT_NUMBER_MASK"]) == record["source_port"]
    assert width(header["SPS_PTP_RECORD_FRAC_MASK"]) == ts["frac"]
    assert (width(header["SPS_PTP_RECORD_STATUS_COUNT_MASK"])
            == sizes["RECORD_QUEUE_DEPTH"].bit_length())

    # Word 0 fields do not overlap
    word0 = 0
    for field in ("VALID", "SOURCE", "INDEX", "DOMAIN", "MSG_TYPE"):
        mask = header[f"SPS_PTP_RECORD_{field}_MASK"]
        assert not word0 & mask, field
        word0 |= mask


def test_macros(rtl, header):
    registers = rtl["registers"]
    for port, offset in CALLS["SPS_PTP_REG_PORT"]:
        expected = registers["PREG_PORT_BASE"] + registers["PREG_PORT_STRIDE"] * port + offset
        assert header[f"SPS_PTP_REG_PORT({port},{offset})"] == expected
    for (word,) in CALLS["SPS_PTP_REG_RECORD_WORD"]:
        assert header[f"SPS_PTP_REG_RECORD_WORD({word})"] == registers["PREG_RECORD_WORD0"] + 4 * word
    for port, index in CALLS["SPS_PTP_REG_PORT_COUNTER"]:
        expected = (registers["PREG_COUNTER_BASE"] + registers["PORT_COUNTER_STRIDE"] * port
                    + 4 * index)
        assert header[f"SPS_PTP_REG_PORT_COUNTER({port},{index})"] == expected
    for (index,) in CALLS["SPS_PTP_REG_CORE_COUNTER"]:
        expected = registers["PREG_CORE_COUNTER_BASE"] + 4 * index
        assert header[f"SPS_PTP_REG_CORE_COUNTER({index})"] == expected


def test_every_macro_checked(rtl, header):
    """No definition in the header escapes the checks above."""
    checked = {header_name(name) for name in rtl["registers"]}
    checked |= {header_name(name) for enum in REG_ENUMS for name in rtl["reg_enums"][enum]}
    checked |= {header_name(name) for enum in PKG_ENUMS for name in rtl["enums"][enum]}
    checked |= {header_name(name) for name in PKG_SIZES}
    checked |= {"SPS_PTP_NOMINAL_INC_HI_RESET", "SPS_PTP_NOMINAL_INC_LO_RESET"}
    checked |= {name for name in header if name.endswith("_MASK")}
    checked |= {name for name in header if "(" in name}
    assert set(header) - checked == set()
