import copy
import json
import re
import subprocess
import tempfile
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DEPOSIT = 0
INDEX = re.compile(r"^(\w+)\[(\d+)\]$")


def list_flops(top="evr_top", file_list="rtl/evr_default.f", parameters=()):
    """Flip-flops of the elaborated design as {hierarchical name: width}.

    Synthesis front end only: the design is read, processes are turned into
    cells and the hierarchy is flattened, and each flop output bit is named by
    the deepest register that carries it, which is the one declared in the
    module that assigns it.  Memories come back separately as {name: words}.
    """
    with tempfile.TemporaryDirectory() as folder:
        netlist = Path(folder) / "top.json"
        overrides = " ".join(f"-G {item}" for item in parameters)
        script = "\n".join(
            [
                f"read_slang --top {top} {overrides} -I {ROOT / 'rtl' / 'include'} -f {ROOT / file_list}",
                f"hierarchy -top {top}",
                "proc",
                "flatten",
                "memory_collect",
                f"write_json {netlist}",
            ]
        )
        result = subprocess.run(
            ["yosys", "-q", "-p", script], cwd=ROOT, capture_output=True, text=True, check=False
        )
        if result.returncode != 0:
            raise RuntimeError(f"elaboration failed:\n{result.stdout}\n{result.stderr}")
        design = json.loads(netlist.read_text())

    module = design["modules"][top]
    names = defaultdict(list)
    for name, info in module["netnames"].items():
        if "$" in name:
            continue
        offset = info.get("offset", 0)
        for index, bit in enumerate(info["bits"]):
            if isinstance(bit, int):
                names[bit].append((name, index + offset))

    widths = {}
    aliases = defaultdict(set)
    for cell in module["cells"].values():
        if "ff" not in cell["type"]:
            continue
        for bit in cell["connections"]["Q"]:
            if not isinstance(bit, int) or not names[bit]:
                raise RuntimeError(f"flop output bit {bit} has no register name")
            ranked = sorted(names[bit], key=lambda item: (-item[0].count("."), len(item[0])))
            name, index = ranked[0]
            widths[name] = max(widths.get(name, 0), index + 1)
            aliases[name].update(other for other, other_index in ranked[1:] if other_index == index)

    memories = {}
    for cell in module["cells"].values():
        if cell["type"] != "$mem_v2" or "proc_rom" in cell["parameters"]["MEMID"]:
            continue
        memories[cell["parameters"]["MEMID"].lstrip("\\")] = int(cell["parameters"]["SIZE"], 2)
    return widths, memories, aliases


def resolve_any(scope, name, aliases):
    """Handle of the register or, where the simulator does not show that name
    (a function result merged with it), of a name that carries the same bits."""
    for candidate in [name] + sorted(aliases.get(name, ()), key=lambda item: (-item.count("."), len(item))):
        try:
            return resolve(scope, candidate)
        except AttributeError:
            continue
    raise AttributeError(f"no name of register {name} is visible in the simulator")


def resolve(scope, path):
    """Handle of a dotted path with generate-loop indices, such as g_phase[3].x."""
    handle = scope
    for part in path.split("."):
        match = INDEX.match(part)
        if match:
            handle = getattr(handle, match.group(1))[int(match.group(2))]
        else:
            handle = getattr(handle, part)
    return handle


class Prefixed:
    """One twin's ports seen under their own names by the board and the bus."""

    def __init__(self, scope, prefix):
        self._scope = scope
        self._prefix = prefix

    def __getattr__(self, name):
        try:
            return getattr(self._scope, self._prefix + name)
        except AttributeError:
            return getattr(self._scope, name)


class StateMirror:
    """Reads and writes every register of one twin from the other."""

    def __init__(self, source, target, widths, memories, aliases):
        self.pairs = []
        self.hidden = []
        for name in sorted(widths):
            try:
                source_handle = resolve_any(source, name, aliases)
                target_handle = resolve_any(target, name, aliases)
            except AttributeError:
                # the front end gives the static locals of a function called in a
                # clocked block flops of their own; every call writes them first
                self.hidden.append(name)
                continue
            if source_handle._type == "GPI_ARRAY":
                # an unpacked array that the front end turned into flops
                for word in source_handle.range:
                    self.pairs.append((f"{name}[{word}]", source_handle[word]._handle, target_handle[word]._handle))
            else:
                self.pairs.append((name, source_handle._handle, target_handle._handle))
        for name, words in sorted(memories.items()):
            source_array = resolve(source, name)
            target_array = resolve(target, name)
            for word in range(words):
                self.pairs.append((f"{name}[{word}]", source_array[word]._handle, target_array[word]._handle))

    def differences(self, skip=()):
        found = []
        for name, source, target in self.pairs:
            if name.startswith(skip):
                continue
            if source.get_signal_val_binstr() != target.get_signal_val_binstr():
                found.append(name)
        return found

    def copy(self):
        """Deposit every differing register of the target from the source."""
        copied = []
        for name, source, target in self.pairs:
            value = source.get_signal_val_binstr()
            if value != target.get_signal_val_binstr():
                target.set_signal_val_binstr(DEPOSIT, value)
                copied.append(name)
        return copied


def flip_bit(handle, bit):
    """Invert one bit of a register in place, as an upset does.

    In an unpacked array the bits are counted word by word from the first
    index, since the front end gives the array as one flat register.
    """
    if handle._type == "GPI_ARRAY":
        words = list(handle.range)
        width = len(handle[words[0]])
        handle = handle[words[bit // width]]
        bit %= width
    raw = handle._handle
    text = raw.get_signal_val_binstr()
    position = len(text) - 1 - bit
    flipped = {"0": "1", "1": "0"}.get(text[position])
    if flipped is None:
        raise RuntimeError(f"bit {bit} of {raw.get_name_string()} is {text[position]}")
    raw.set_signal_val_binstr(DEPOSIT, text[:position] + flipped + text[position + 1:])
    return int(text[position])


PLANT_STATE = ("clock", "previous_pwm", "fine_held", "current", "vcap", "vout")
CONVERTER_STATE = ("pending", "starts", "returned", "last_start", "last_code", "valid_driven")


def copy_board(source, target):
    """Make the target's plant and converters continue exactly as the source's."""
    for name in PLANT_STATE:
        setattr(target.plant, name, copy.copy(getattr(source.plant, name)))
    for mine, theirs in zip(source.converters, target.converters):
        for name in CONVERTER_STATE:
            setattr(theirs, name, copy.copy(getattr(mine, name)))
    # the converter pins as the source board drove them in the clock just run, since
    # a value just deposited on the source pins cannot be read back yet
    for mine, theirs in zip(source.converters, target.converters):
        code, tag, due = 0, 0, None
        if mine.returns:
            due, code, tag = mine.returns[-1]
        theirs.write_code(code & ((1 << mine.width) - 1))
        if theirs.write_tag is not None:
            theirs.write_tag(tag & 7)
        theirs.write_valid(1 if due == source.clock - 1 else 0)
    target.clock = source.clock
    target.dac_code = source.dac_code
    target._fine_word = source._fine_word
    target.monitor.previous_pwm = source.monitor.previous_pwm
    target.monitor.previous_fine = source.monitor.previous_fine
    target.monitor.rise_clock = list(source.monitor.rise_clock)
