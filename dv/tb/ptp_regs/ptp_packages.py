# =============================================================================
# ptp_packages.py : constants and layouts read from the PTP core packages
# =============================================================================

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl" / "ptp" / "sps_ptp_pkg.sv"
REG_PKG = ROOT / "rtl" / "ptp" / "sps_ptp_reg_pkg.sv"

LITERAL = re.compile(r"(\d*)'[sS]?([hHdDbBoO])([0-9a-fA-F_]+)")


def _strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _literal(match):
    base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2).lower()]
    return int(match.group(3).replace("_", ""), base)


def _value(expression, names):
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
            value = (value << width) | (_literal(match) & ((1 << width) - 1))
        return value

    def cast(width, value):
        return value & ((1 << width) - 1)

    text = LITERAL.sub(lambda match: str(_literal(match)), expression)
    text = re.sub(r"(\w+)'\(", r"_cast(\1, ", text)
    text = re.sub(r"(?<![\w'])(\d[\d_]*)", lambda match: match.group(1).replace("_", ""), text)
    text = text.replace("/", "//")
    scope = {"_cast": cast, **names}
    for word in re.findall(r"[A-Za-z_]\w*", text):
        if word not in scope:
            raise KeyError(word)
    return int(eval(text, {"__builtins__": {}}, scope))


def _localparams(text, names):
    pattern = re.compile(r"localparam\s+(?:int\s+unsigned|int|logic(?:\s*\[[^\]]*\])?)"
                         r"\s+(\w+)\s*=\s*([^;]+);")
    values = {}
    for name, expression in pattern.findall(text):
        try:
            values[name] = _value(expression, {**names, **values})
        except KeyError:
            pass
    return values


def _width(declaration, names, types):
    match = re.fullmatch(r"(\w+)((?:\s*\[[^\]]+\])*)", declaration.strip())
    width = 1 if match.group(1) == "logic" else types[match.group(1)][0]
    for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", match.group(2)):
        width *= _value(high, names) - _value(low, names) + 1
    return width


class Layout:
    """Fields of a packed structure: name to (low bit, width), first member
    highest."""

    def __init__(self, members):
        self.fields = {}
        self.width = sum(width for _, width in members)
        low = self.width
        for name, width in members:
            low -= width
            self.fields[name] = (low, width)

    def get(self, value, name):
        low, width = self.fields[name]
        return (value >> low) & ((1 << width) - 1)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            low, width = self.fields[name]
            word |= (value & ((1 << width) - 1)) << low
        return word

    def unpack(self, value):
        return {name: self.get(value, name) for name in self.fields}


def _types(text, names):
    types = {}
    enums = {}
    pattern = r"typedef\s+(enum|struct)\s*([^{]*)\{([^}]*)\}\s*(\w+)\s*;"
    for kind, base, body, name in re.findall(pattern, text):
        if kind == "enum":
            types[name] = (_width(base, names, types), None)
            enums[name] = {}
            for entry in body.split(","):
                item, _, value = entry.partition("=")
                enums[name][item.strip()] = _value(value, names)
        else:
            members = []
            for line in body.split(";"):
                match = re.fullmatch(r"\s*(\w+(?:\s*\[[^\]]*\])*)\s+(\w+)\s*", line)
                if match:
                    members.append((match.group(2), _width(match.group(1), names, types)))
            layout = Layout(members)
            types[name] = (layout.width, layout)
    return types, enums


_pkg_text = _strip_comments(PKG.read_text())
_reg_text = _strip_comments(REG_PKG.read_text())

SIZES = _localparams(_pkg_text, {})
_types_table, ENUMS = _types(_pkg_text, SIZES)
LAYOUTS = {name: layout for name, (_, layout) in _types_table.items() if layout}
REGS = _localparams(_reg_text, SIZES)
_, REG_ENUMS = _types(_reg_text, SIZES)
