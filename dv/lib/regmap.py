import re
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
INCLUDE_DIR = ROOT / "rtl" / "include"
REGMAP_INCLUDE = INCLUDE_DIR / "evr_regmap.vh"
FORMATS_INCLUDE = INCLUDE_DIR / "evr_formats.vh"
STATES_INCLUDE = INCLUDE_DIR / "evr_states.vh"
BANK_RESETS_INCLUDE = INCLUDE_DIR / "evr_bank_resets.vh"
SPEC = ROOT / "doc" / "interface.rst"

PHASES = 8
BANK_SETS = 9

# localparam parsing

LOCALPARAM = re.compile(r"^\s*localparam\s+(?:integer\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*(.+?);", re.M)
SIZED = re.compile(r"(\d+)?'([hdbo])([0-9a-fA-F_xzXZ]+)")


def _literal(text):
    match = SIZED.fullmatch(text.strip())
    if not match:
        return None
    width = int(match.group(1)) if match.group(1) else None
    base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
    value = int(match.group(3).replace("_", ""), base)
    return value, width


def _split_top(text):
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "({":
            depth += 1
        elif char in ")}":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts]


def evaluate(text, names):
    """Value of a localparam right-hand side: sized literals, concatenations,
    integers and simple arithmetic on earlier names."""
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        value = 0
        for part in _split_top(text[1:-1]):
            literal = _literal(part)
            if literal is None or literal[1] is None:
                raise ValueError(f"unsized concatenation part {part!r}")
            part_value, width = literal
            value = (value << width) | (part_value & ((1 << width) - 1))
        return value
    literal = _literal(text)
    if literal is not None:
        return literal[0]

    def replace_literal(match):
        return str(_literal(match.group(0))[0])

    expression = SIZED.sub(replace_literal, text)
    expression = re.sub(r"\b[A-Za-z_]\w*\b", lambda m: str(names[m.group(0)]), expression)
    if not re.fullmatch(r"[\d\s+\-*()<>]+", expression):
        raise ValueError(f"cannot evaluate {text!r}")
    return int(eval(expression, {"__builtins__": {}}))  # digits and operators only


def parse_localparams(*paths):
    names = {}
    for path in paths:
        source = re.sub(r"//[^\n]*", "", Path(path).read_text())
        for match in LOCALPARAM.finditer(source):
            names[match.group(1)] = evaluate(match.group(2), names)
    return names


def include_order(path=REGMAP_INCLUDE):
    source = re.sub(r"//[^\n]*", "", Path(path).read_text())
    return [match.group(1) for match in LOCALPARAM.finditer(source)]


# specification tables

@dataclass
class Field:
    name: str
    lsb: int
    width: int

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    name: str
    address: int
    access: str
    reset: int
    fields: list = field(default_factory=list)
    reset_text: str = ""
    group: str = ""

    @property
    def mask(self):
        mask = 0
        for item in self.fields:
            mask |= item.mask
        return mask

    def field(self, name):
        for item in self.fields:
            if item.name == name:
                return item
        raise KeyError(f"{self.name} has no field {name}")


def _rst_tables(text):
    """Every list-table of the document as (section, rows of cells)."""
    lines = text.splitlines()
    tables = []
    section = ""
    index = 0
    while index < len(lines):
        line = lines[index]
        if index + 1 < len(lines) and re.fullmatch(r"[=\-]{3,}", lines[index + 1]) and line.strip():
            section = line.strip()
        if line.startswith(".. list-table::"):
            rows = []
            index += 1
            while index < len(lines) and (not lines[index].strip() or lines[index].startswith(" ")):
                row_line = lines[index]
                if row_line.startswith("   * - "):
                    rows.append([row_line[7:].strip()])
                elif row_line.startswith("     - "):
                    rows[-1].append(row_line[7:].strip())
                elif row_line.startswith("       ") and rows:
                    rows[-1][-1] = (rows[-1][-1] + " " + row_line.strip()).strip()
                index += 1
            tables.append((section, rows))
            continue
        index += 1
    return tables


FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]\s*(?:([A-Z][A-Z0-9_]*)(?![a-z]))?")


def parse_fields(text, default_name):
    """Fields from a cell such as '[11:0] LIMIT Vout code, [19:16] COUNT'."""
    fields = []
    # 'bits [31:0]' names a slice of a wider quantity, not a field
    cleaned = re.sub(r"bits \[\d+:\d+\](; reading \w+ latches this half)?", "", text)
    for match in FIELD.finditer(cleaned):
        msb = int(match.group(1))
        lsb = int(match.group(2)) if match.group(2) is not None else msb
        name = match.group(3) or default_name
        if name in ("N",):
            name = default_name
        fields.append(Field(name, lsb, msb - lsb + 1))
    names = [item.name for item in fields]
    for index, item in enumerate(fields):
        if names.count(item.name) > 1:
            item.name = f"{item.name}{index}"
    return fields


def _number(text):
    text = text.strip().split()[0]
    return int(text, 0)


def spec_registers(phases=PHASES, has_rpr=True, has_tre=True, spec_path=SPEC):
    """Registers of the specification's register map, one entry per address.

    Returns (registers by address, conflicts), where conflicts lists addresses
    that two table rows claim."""
    tables = _rst_tables(Path(spec_path).read_text())
    registers = {}
    conflicts = []

    def add(register):
        if register.address in registers:
            conflicts.append((register.address, registers[register.address].name, register.name))
            return
        registers[register.address] = register

    bank_rows = []
    set_resets = {}
    for section, rows in tables:
        if not rows:
            continue
        header = rows[0]
        if section == "Coefficient banks" and header[:2] == ["Set", "Phases"]:
            for row in rows[1:]:
                set_resets[int(row[0])] = {name: _number(text) for name, text in zip(header[2:], row[2:])}
            continue
        if section in ("Live registers", "Telemetry") and header[:3] == ["Address", "Name", "Access"]:
            for address_text, name, access, reset_text, fields_text in rows[1:]:
                _live_row(add, section, address_text, name, access, reset_text, fields_text, phases, has_rpr, has_tre)
        elif section == "Committed global set" and header[:2] == ["Address", "Name"]:
            for address_text, name, reset_text, fields_text in rows[1:]:
                _committed_row(add, address_text, name, reset_text, fields_text)
        elif section == "Coefficient banks" and header[:2] == ["Offset", "Name"]:
            bank_rows = rows[1:]
    # a word whose reset differs by set reads "by set" and takes its value
    # from the table of set resets
    resets = {}
    for bank in range(BANK_SETS):
        for offset_text, name, reset_text, format_text in bank_rows:
            fields = [Field(name, item.lsb, item.width) for item in parse_fields(format_text, name)]
            reset = set_resets[bank][name] if reset_text == "by set" else _number(reset_text)
            resets[bank, name] = reset
            add(Register(f"BANK{bank}_{name}", 0x400 + 0x40 * bank + _number(offset_text), "RW",
                         reset, fields, reset_text, "bank"))
    _shadow_coefficients(add, resets)
    return registers, conflicts


def _live_row(add, section, address_text, name, access, reset_text, fields_text, phases, has_rpr, has_tre):
    access_code = access.split(",")[0].strip()
    if name == "BUILD":
        reset = phases | (int(has_rpr) << 4) | (int(has_tre) << 5)
    elif reset_text.startswith("0") or reset_text[0].isdigit():
        reset = _number(reset_text)
    else:
        raise ValueError(f"unexpected reset {reset_text!r} of {name}")
    fields = parse_fields(fields_text, name)
    if name == "PHASE_FAULT":
        fields = [Field("PHASE", 0, phases)]
    if not fields:
        fields = [Field("VALUE", 0, 32)]
    if address_text.startswith("0x050 + 4k"):
        for k in range(phases):
            add(Register(f"IPH{k}", 0x050 + 4 * k, access_code, reset, fields, reset_text, section))
        return
    match = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ 8i", address_text)
    if match:
        base = int(match.group(1), 16)
        stem = name.split("[")[0]
        for i in range(16):
            add(Register(f"{stem}{i}", base + 8 * i, access_code, reset, fields, reset_text, section))
        return
    add(Register(name, _number(address_text), access_code, reset, fields, reset_text, section))


def _committed_row(add, address_text, name, reset_text, fields_text):
    fields = parse_fields(fields_text, name)
    if address_text.startswith("0x190 + 4(n-1)"):
        for n in range(1, 9):
            add_level = 240 * n
            drop_level = max(0, 240 * (n - 1) - 80)
            reset = (drop_level << 16) | add_level
            add(Register(f"PH_THRESH{n}", 0x190 + 4 * (n - 1), "RW", reset, fields, reset_text, "committed"))
        return
    add(Register(name, _number(address_text), "RW", _number(reset_text), fields, reset_text, "committed"))


SHADOW_WORDS = ("KP", "KI", "KD", "ALPHA", "KAW")
SHADOW_DROP = 8
SHADOW_W = 10


def shadow_pair(value):
    """Lower and upper 10-bit shadow coefficients of an 18-bit main one."""
    signed = value - (1 << 18) if value >> 17 & 1 else value
    lower = signed >> SHADOW_DROP
    upper = -((-signed) >> SHADOW_DROP)
    limit = 1 << (SHADOW_W - 1)
    lower = max(-limit, min(limit - 1, lower))
    upper = max(-limit, min(limit - 1, upper))
    return lower, upper


def shadow_word(value):
    lower, upper = shadow_pair(value)
    mask = (1 << SHADOW_W) - 1
    return (lower & mask) | ((upper & mask) << 16)


def _shadow_coefficients(add, resets):
    fields = [Field("LOWER", 0, SHADOW_W), Field("UPPER", 16, SHADOW_W)]
    for bank in range(BANK_SETS):
        for word, name in enumerate(SHADOW_WORDS):
            add(Register(f"SHADOW{bank}_{name}", 0x700 + 0x20 * bank + 4 * word, "RO",
                         shadow_word(resets[bank, name]), fields, "derived", "shadow"))


# the include

class RegMap:
    """Addresses, fields and reset values from the shared include, with the
    specification's access types and field ranges alongside."""

    def __init__(self, phases=PHASES, has_rpr=True, has_tre=True):
        self.constants = parse_localparams(FORMATS_INCLUDE, STATES_INCLUDE, REGMAP_INCLUDE, BANK_RESETS_INCLUDE)
        self.regmap_names = include_order(REGMAP_INCLUDE)
        self.phases = phases
        self.spec, self.conflicts = spec_registers(phases, has_rpr, has_tre)
        self.by_name = {register.name: register for register in self.spec.values()}

    def const(self, name):
        return self.constants[f"EVR_{name}"] if not name.startswith("EVR_") else self.constants[name]

    def addr(self, name):
        return self.const(f"{name}_ADDR")

    def lsb(self, register, field_name):
        key = f"EVR_{register}_{field_name}_LSB"
        if key in self.constants:
            return self.constants[key]
        return self.by_name[register].field(field_name).lsb

    def width(self, register, field_name):
        key = f"EVR_{register}_{field_name}_W"
        if key in self.constants:
            return self.constants[key]
        return self.by_name[register].field(field_name).width

    def reset(self, name):
        key = f"EVR_{name}_RESET"
        if key in self.constants:
            return self.constants[key]
        return self.by_name[name].reset

    def get(self, register, field_name, value):
        return (value >> self.lsb(register, field_name)) & ((1 << self.width(register, field_name)) - 1)

    def put(self, register, field_name, value, word=0):
        lsb = self.lsb(register, field_name)
        mask = ((1 << self.width(register, field_name)) - 1) << lsb
        return (word & ~mask) | ((value << lsb) & mask)

    def iph_addr(self, k):
        return self.addr("IPH") + 4 * k

    def bank_addr(self, bank, word):
        return self.addr("BANK_BASE") + self.const("BANK_STRIDE") * bank + self.const(f"BANK_{word}_OFS")

    def ph_thresh_addr(self, count):
        return self.addr("PH_THRESH") + 4 * (count - 1)

    def log_addr(self, entry, cause=False):
        return self.addr("LOG_BASE") + self.const("LOG_STRIDE") * entry + (4 if cause else 0)

    def shadow_coef_addr(self, bank, word):
        return self.addr("SHADOW_COEF") + 0x20 * bank + 4 * SHADOW_WORDS.index(word)

    def register_at(self, address):
        return self.spec.get(address)

    def mapped(self, address):
        return address in self.spec
