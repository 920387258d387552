#!/usr/bin/env python3
"""Check that a gate netlist keeps every TMR copy, configuration copy and shadow channel as its own storage."""

import argparse
import gzip
import json
import re
import sys

TMR_MODULE = "evr_tmr_reg"
COPY_NAMES = ("u_copy0", "u_copy1", "u_copy2")

STORAGE_MODULE = "evr_regs_copy"
WORD_MODULE = "evr_regs_word"
SIGNATURE_MODULE = "evr_regs_sig"
SHADOW_MODULE = "evr_rpr"
CHANNEL_MODULE = "evr_rpr_chan"
# channel state and the channel's own captures and flags named in the
# specification, with their widths in bits
CHANNEL_STATE = {"integ": 20, "dstate": 19, "saterr": 18, "ep": 9, "err_s0": 9, "err_kd_s0": 9,
                 "vin_s0": 10, "run_s0": 1, "hold_s0": 1}
WORD_COPIES = {"u_copy_a": "a", "u_copy_b": "b"}
REQUIRED_ROLES = ["copy_a", "copy_b", "signature"]
DERIVED_ROLES = ["derived_a", "derived_b"]

VERILOG_KEYWORDS = {
    "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1",
    "tri", "wand", "wor", "parameter", "localparam", "specify", "endspecify",
    "always", "initial", "genvar", "integer",
}


def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt", encoding="utf-8", errors="replace")
    return open(path, encoding="utf-8", errors="replace")


def liberty_flops(paths):
    """Names of the cells that hold an ff or ff_bank group."""
    flops = set()
    cell_re = re.compile(r'\bcell\s*\(\s*"?([^")\s]+)"?\s*\)')
    for path in paths:
        with open_text(path) as handle:
            text = handle.read()
        starts = [(m.start(), m.group(1)) for m in cell_re.finditer(text)]
        if not starts:
            raise SystemExit(f"error: no cell group in {path}")
        for index, (start, name) in enumerate(starts):
            end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
            if re.search(r"\bff(_bank)?\s*\(", text[start:end]):
                flops.add(name)
    return flops


TOKEN_RE = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|\S")


def strip_verilog(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    return re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)


def plain_name(token):
    return token[1:] if token.startswith("\\") else token


def parse_netlist(path):
    """Map module name to a list of (cell or module type, instance name)."""
    with open_text(path) as handle:
        tokens = TOKEN_RE.findall(strip_verilog(handle.read()))
    modules = {}
    position = 0
    count = len(tokens)
    while position < count:
        if tokens[position] != "module":
            position += 1
            continue
        name = plain_name(tokens[position + 1])
        instances = []
        position += 2
        while position < count and tokens[position] != ";":
            position += 1
        position += 1

        # one statement at a time up to endmodule
        while position < count and tokens[position] != "endmodule":
            statement = []
            depth = 0
            while position < count:
                token = tokens[position]
                position += 1
                if token == "(":
                    depth += 1
                elif token == ")":
                    depth -= 1
                elif token == ";" and depth == 0:
                    break
                elif token == "endmodule" and depth == 0:
                    position -= 1
                    break
                statement.append(token)
            if not statement or statement[0] in VERILOG_KEYWORDS:
                continue
            kind = plain_name(statement[0])
            rest = statement[1:]
            if rest and rest[0] == "#":
                depth = 0
                for skip, token in enumerate(rest[1:], start=1):
                    if token == "(":
                        depth += 1
                    elif token == ")":
                        depth -= 1
                        if depth == 0:
                            rest = rest[skip + 1:]
                            break
            if len(rest) < 2 or rest[1] != "(":
                raise SystemExit(f"error: {path}: module {name}: cannot read statement "
                                 f"'{' '.join(statement[:6])} ...'")
            instances.append((kind, plain_name(rest[0])))
        modules[name] = instances
        position += 1
    if not modules:
        raise SystemExit(f"error: no module in {path}")
    return modules


def leaf_instances(modules, top):
    """Yield (dotted path below the top, cell type) of every leaf instance."""
    if top not in modules:
        raise SystemExit(f"error: top module {top} is not in the netlist")
    stack = [(top, "")]
    while stack:
        module, prefix = stack.pop()
        for kind, name in modules[module]:
            if kind in modules:
                stack.append((kind, f"{prefix}{name}."))
            else:
                yield f"{prefix}{name}", kind


def flop_counts(modules, top, flops, wanted):
    """Flip-flops below each wanted instance path, from kept modules or flat names alike."""
    counts = dict.fromkeys(wanted, 0)
    for path, kind in leaf_instances(modules, top):
        if kind not in flops:
            continue
        parts = path.split(".")
        for depth in range(1, len(parts)):
            prefix = ".".join(parts[:depth])
            if prefix in counts:
                counts[prefix] += 1
    return counts


def register_name(leaf):
    """Register of a flip-flop instance name, such as integ for integ[3]$_DFF_PN0_."""
    return re.split(r"[\[$]", leaf, maxsplit=1)[0]


def channel_flops(modules, top, flops, paths):
    """Flip-flops of each register below each channel path, and whether the
    path is an instance of a module of its own in the netlist."""
    registers = {path: {} for path in paths}
    kept = dict.fromkeys(paths, False)
    stack = [(top, "")]
    while stack:
        module, prefix = stack.pop()
        for kind, name in modules[module]:
            path = f"{prefix}{name}"
            if kind in modules:
                if path in kept:
                    kept[path] = True
                stack.append((kind, path + "."))
                continue
            if kind not in flops:
                continue
            for channel in paths:
                if path.startswith(channel + "."):
                    leaf = path[len(channel) + 1:].split(".")[-1]
                    counts = registers[channel]
                    counts[register_name(leaf)] = counts.get(register_name(leaf), 0) + 1
    return registers, kept


def literal_value(text):
    """Integer value of a constant as slang prints it, such as 7, 32'd4095 or 20'hfffff."""
    match = re.fullmatch(r"(?:\d+)?'s?([bodh])([0-9a-fA-F_]+)|(-?\d+)", text.strip())
    if not match:
        raise SystemExit(f"error: cannot read the constant '{text}'")
    if match.group(3) is not None:
        return int(match.group(3))
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(1)]
    return int(match.group(2).replace("_", ""), base)


class Instance:
    def __init__(self, path, module, parameters, parent):
        self.path = path
        self.module = module
        self.parameters = parameters
        self.parent = parent

    def parameter(self, name):
        if name not in self.parameters:
            raise SystemExit(f"error: no {name} on {self.path} ({self.module})")
        return literal_value(self.parameters[name])


def rtl_instances(ast_path, top):
    """Every module instance of the elaborated RTL below the top, with its parameters."""
    with open(ast_path, encoding="utf-8") as handle:
        ast = json.load(handle)

    # slang writes a repeated instance body once and refers to it by address
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[node["addr"]] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(ast)

    def body_of(instance):
        body = instance.get("body")
        if isinstance(body, dict):
            return body
        if isinstance(body, str):
            address = int(body.split()[0])
            if address in bodies:
                return bodies[address]
        raise SystemExit(f"error: {ast_path}: no body for instance {instance.get('name')}")

    found = []

    def walk(members, prefix, parent):
        for member in members:
            if not isinstance(member, dict):
                continue
            kind = member.get("kind")
            if kind == "Instance":
                body = body_of(member)
                parameters = {item["name"]: item["value"] for item in body.get("members", [])
                              if isinstance(item, dict) and item.get("kind") == "Parameter"
                              and "value" in item}
                instance = Instance(f"{prefix}{member['name']}", body.get("name"), parameters,
                                    parent)
                found.append(instance)
                walk(body.get("members", []), instance.path + ".", instance)
            elif kind == "GenerateBlock":
                if member.get("isUninstantiated"):
                    continue
                name = member.get("name", "")
                walk(member.get("members", []), f"{prefix}{name}." if name else prefix, parent)
            elif kind == "GenerateBlockArray":
                for block in member.get("members", []):
                    if isinstance(block, dict) and not block.get("isUninstantiated"):
                        index = block.get("constructIndex", 0)
                        walk(block.get("members", []), f"{prefix}{member['name']}[{index}].",
                             parent)

    tops = [m for m in ast.get("design", {}).get("members", [])
            if isinstance(m, dict) and m.get("kind") == "Instance" and m.get("name") == top]
    if len(tops) != 1:
        raise SystemExit(f"error: {ast_path}: top {top} not found")
    walk(body_of(tops[0]).get("members", []), "", None)
    return found


def storage_role(instance):
    """Role of a configuration storage instance and the flip-flops it must keep."""
    parent = instance.parent
    width = instance.parameter("WIDTH")
    if parent is not None and parent.module == WORD_MODULE:
        # undefined bits of a word have no reader, so synthesis removes their flops
        kept = bin(parent.parameter("MASK") & ((1 << width) - 1)).count("1")
        kind = "copy" if parent.parameter("SHADOW") != 0 else "derived"
        name = instance.path.rsplit(".", 1)[-1]
        if name not in WORD_COPIES:
            raise SystemExit(f"error: unexpected storage instance {instance.path}")
        return f"{kind}_{WORD_COPIES[name]}", kept
    if parent is not None and parent.module == SIGNATURE_MODULE:
        return "signature", width
    raise SystemExit(f"error: {instance.path} is not in a word or the signature unit")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--ast", required=True, help="slang --ast-json dump of the same build")
    parser.add_argument("--top", required=True)
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--units", nargs="*", default=[],
                        help="instances of the top that must hold at least one TMR register")
    parser.add_argument("--present", nargs="*", default=[],
                        help="modules whose every RTL instance must keep flip-flops in the netlist")
    parser.add_argument("--report", help="write the tables here as well")
    args = parser.parse_args()

    flops = liberty_flops(args.liberty)
    if not flops:
        raise SystemExit("error: the Liberty files define no flip-flop")
    modules = parse_netlist(args.netlist)
    instances = rtl_instances(args.ast, args.top)
    registers = [i for i in instances if i.module == TMR_MODULE]
    storage = [i for i in instances if i.module == STORAGE_MODULE]
    units = [i for i in instances if i.module in args.present]
    wanted = {f"{i.path}.{copy}" for i in registers for copy in COPY_NAMES}
    wanted |= {i.path for i in storage + units}
    counts = flop_counts(modules, args.top, flops, wanted)

    # TMR registers, three full copies each
    shown = []
    details = []
    failures = 0
    shown.append(f"{'register':40} {'width':>5} {'copy0':>5} {'copy1':>5} {'copy2':>5}  result")
    for register in sorted(registers, key=lambda i: i.path):
        width = register.parameter("WIDTH")
        found = [counts[f"{register.path}.{copy}"] for copy in COPY_NAMES]
        good = all(count == width for count in found)
        failures += not good
        shown.append(f"{register.path:40} {width:5} {found[0]:5} {found[1]:5} {found[2]:5}  "
                     f"{'ok' if good else 'FAIL'}")
    for unit in args.units:
        if not any(r.path.startswith(unit + ".") for r in registers):
            shown.append(f"{unit}: no TMR register found in the RTL  FAIL")
            failures += 1
    if not registers:
        shown.append("no TMR register found in the RTL  FAIL")
        failures += 1
    total_bits = sum(r.parameter("WIDTH") for r in registers)
    shown.append(f"{len(registers)} TMR registers, {total_bits} bits, {3 * total_bits} "
                 f"flip-flops expected")

    # configuration copies, derived pairs and signatures, each its own storage
    roles = {}
    details.append("")
    details.append(f"{'storage':56} {'role':10} {'bits':>4} {'flops':>5}  result")
    for instance in sorted(storage, key=lambda i: i.path):
        role, expected = storage_role(instance)
        found = counts[instance.path]
        good = found == expected
        entry = roles.setdefault(role, [0, 0, 0, []])
        entry[0] += 1
        entry[1] += expected
        entry[2] += found
        if not good:
            entry[3].append(f"{instance.path}: {found} flip-flops for {expected} bits")
        details.append(f"{instance.path:56} {role:10} {expected:4} {found:5}  "
                       f"{'ok' if good else 'FAIL'}")
    required = list(REQUIRED_ROLES)
    if any(i.module == SHADOW_MODULE for i in instances):
        required += DERIVED_ROLES
    shown.append("")
    shown.append(f"{'storage role':14} {'instances':>9} {'bits':>6} {'flops':>6}  result")
    for role in sorted(set(roles) | set(required)):
        count, expected, found, bad = roles.get(role, [0, 0, 0, []])
        good = count > 0 and not bad
        failures += not good
        shown.append(f"{role:14} {count:9} {expected:6} {found:6}  "
                     f"{'ok' if good else 'FAIL'}")
        for line in bad:
            shown.append(f"  {line}  FAIL")

    # units that synthesis must not remove
    shown.append("")
    shown.append(f"{'unit':40} {'module':12} {'flops':>6}  result")
    for module in args.present:
        matches = [i for i in units if i.module == module]
        if not matches:
            shown.append(f"{'-':40} {module:12} {0:6}  FAIL (not in the RTL)")
            failures += 1
        for unit in matches:
            good = counts[unit.path] > 0
            failures += not good
            shown.append(f"{unit.path:40} {module:12} {counts[unit.path]:6}  "
                         f"{'ok' if good else 'FAIL'}")

    # shadow channels: each its own module, with every register kept in both
    channels = sorted(i.path for i in instances if i.module == CHANNEL_MODULE)
    if channels or any(i.module == SHADOW_MODULE for i in instances):
        shown.append("")
        shown.append(f"{'shadow channel':40} {'module':>6} {'flops':>6} "
                     + " ".join(f"{name:>6}" for name in CHANNEL_STATE) + "  result")
        registers, kept = channel_flops(modules, args.top, flops, channels)
        if len(channels) != 2:
            shown.append(f"{len(channels)} shadow channels found in the RTL, 2 expected  FAIL")
            failures += 1
        for channel in channels:
            counts = registers[channel]
            state = [counts.get(name, 0) for name in CHANNEL_STATE]
            good = kept[channel] and all(found == width for found, width
                                         in zip(state, CHANNEL_STATE.values()))
            failures += not good
            shown.append(f"{channel:40} {'kept' if kept[channel] else 'flat':>6} "
                         f"{sum(counts.values()):6} " + " ".join(f"{found:6}" for found in state)
                         + f"  {'ok' if good else 'FAIL'}")
        # a register whose flops sit in one channel only was joined with the
        # other channel's equal register
        if len(channels) == 2:
            first, second = (registers[channel] for channel in channels)
            one_sided = sorted(name for name in set(first) | set(second)
                               if (first.get(name, 0) == 0) != (second.get(name, 0) == 0))
            for name in one_sided:
                shown.append(f"  {name}: {first.get(name, 0)} flip-flops in {channels[0]}, "
                             f"{second.get(name, 0)} in {channels[1]}  FAIL")
            failures += len(one_sided)
            details.append("")
            details.append(f"{'channel register':24} " + " ".join(f"{c:>28}" for c in channels))
            for name in sorted(set(first) | set(second)):
                details.append(f"{name:24} {first.get(name, 0):28} {second.get(name, 0):28}")

    shown.append(f"{failures} failing")
    text = "\n".join(shown) + "\n"
    sys.stdout.write(text)
    if args.report:
        with open(args.report, "w", encoding="utf-8") as handle:
            handle.write(text + "\n".join(details) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
