#!/usr/bin/env python3
"""Check that a gate netlist keeps every TMR copy, configuration copy and shadow channel as its own storage."""

import argparse
import gzip
import json
import re
import sys

COPY_NAMES = ("u_copy0", "u_copy1", "u_copy2")
WORD_COPIES = {"u_copy_a": "a", "u_copy_b": "b"}
# channel state and the channel's own captures and flags named in the
# specification, with their widths in bits
CHANNEL_STATE = {"integ": 20, "dstate": 19, "saterr": 18, "ep": 9, "err_s0": 9, "err_kd_s0": 9,
                 "vin_s0": 10, "run_s0": 1, "hold_s0": 1}
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1", "tri",
            "parameter", "localparam", "specify", "always", "initial", "genvar", "integer"}
INSTANCE = re.compile(r"(\\\S+|[\w$]+)\s+(?:#\s*\(.*\)\s*)?(\\\S+|[\w$]+)\s*\(", re.S)


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt", encoding="utf-8", errors="replace") as handle:
        return handle.read()


def liberty_flops(paths):
    """Names of the cells that hold an ff or ff_bank group."""
    flops = set()
    for path in paths:
        groups = re.split(r"\bcell\s*\(", read_text(path))[1:]
        if not groups:
            raise SystemExit(f"error: no cell group in {path}")
        flops |= {group.split(")", 1)[0].strip(' "') for group in groups
                  if re.search(r"\bff(_bank)?\s*\(", group)}
    if not flops:
        raise SystemExit("error: the Liberty files define no flip-flop")
    return flops


def parse_netlist(path):
    """Map module name to a list of (cell or module type, instance name)."""
    text = re.sub(r"/\*.*?\*/|//[^\n]*|\(\*.*?\*\)", " ", read_text(path), flags=re.S)
    modules = {}
    for name, body in re.findall(r"\bmodule\s+(\\\S+|[\w$]+)(.*?)\bendmodule\b", text, flags=re.S):
        instances = []
        for statement in body.split(";")[1:]:
            statement = statement.strip()
            if not statement or statement.split(None, 1)[0] in KEYWORDS:
                continue
            match = INSTANCE.match(statement)
            if not match:
                raise SystemExit(f"error: {path}: module {name}: cannot read statement '{statement[:60]} ...'")
            instances.append(tuple(part.lstrip("\\") for part in match.groups()))
        modules[name.lstrip("\\")] = instances
    if not modules:
        raise SystemExit(f"error: no module in {path}")
    return modules


def netlist_flops(modules, top):
    """Dotted path of every flip-flop below the top, and the paths that are module instances."""
    if top not in modules:
        raise SystemExit(f"error: top module {top} is not in the netlist")
    leaves, kept, stack = [], set(), [(top, "")]
    while stack:
        module, prefix = stack.pop()
        for kind, name in modules[module]:
            if kind in modules:
                kept.add(prefix + name)
                stack.append((kind, f"{prefix}{name}."))
            else:
                leaves.append((prefix + name, kind))
    return leaves, kept


def literal_value(text):
    """Integer value of a constant as slang prints it, such as 7, 32'd4095 or 20'hfffff."""
    match = re.fullmatch(r"(?:\d+)?'s?([bodh])([0-9a-fA-F_]+)|(-?\d+)", text.strip())
    if not match:
        raise SystemExit(f"error: cannot read the constant '{text}'")
    if match.group(3) is not None:
        return int(match.group(3))
    return int(match.group(2).replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(1)])


class Instance:
    def __init__(self, path, module, parameters, parent):
        self.path, self.module, self.parameters, self.parent = path, module, parameters, parent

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
    pending = [ast]
    while pending:
        node = pending.pop()
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[node["addr"]] = node
            pending.extend(node.values())
        elif isinstance(node, list):
            pending.extend(node)

    def body_of(instance):
        body = instance.get("body")
        if isinstance(body, str):
            body = bodies.get(int(body.split()[0]))
        if not isinstance(body, dict):
            raise SystemExit(f"error: {ast_path}: no body for instance {instance.get('name')}")
        return body

    found = []

    def walk(members, prefix, parent):
        for member in members:
            kind = member.get("kind") if isinstance(member, dict) else None
            if kind == "Instance":
                body = body_of(member)
                parameters = {item["name"]: item["value"] for item in body.get("members", [])
                              if item.get("kind") == "Parameter" and "value" in item}
                instance = Instance(prefix + member["name"], body.get("name"), parameters, parent)
                found.append(instance)
                walk(body.get("members", []), instance.path + ".", instance)
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                name = member.get("name", "")
                walk(member.get("members", []), f"{prefix}{name}." if name else prefix, parent)
            elif kind == "GenerateBlockArray":
                for block in member.get("members", []):
                    if not block.get("isUninstantiated"):
                        walk(block.get("members", []),
                             f"{prefix}{member['name']}[{block.get('constructIndex', 0)}].", parent)

    tops = [m for m in ast.get("design", {}).get("members", [])
            if m.get("kind") == "Instance" and m.get("name") == top]
    if len(tops) != 1:
        raise SystemExit(f"error: {ast_path}: top {top} not found")
    walk(body_of(tops[0]).get("members", []), "", None)
    return found


def storage_role(instance):
    """Role of a configuration storage instance and the flip-flops it must keep."""
    parent = instance.parent
    width = instance.parameter("WIDTH")
    name = instance.path.rsplit(".", 1)[-1]
    if parent is not None and parent.module == "evr_regs_word" and name in WORD_COPIES:
        # undefined bits of a word have no reader, so synthesis removes their flops
        kept = bin(parent.parameter("MASK") & ((1 << width) - 1)).count("1")
        kind = "copy" if parent.parameter("SHADOW") != 0 else "derived"
        return f"{kind}_{WORD_COPIES[name]}", kept
    if parent is not None and parent.module == "evr_regs_sig":
        return "signature", width
    raise SystemExit(f"error: unexpected storage instance {instance.path}")


def verdict(good):
    return "ok" if good else "FAIL"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--ast", required=True, help="slang --ast-json dump of the same build")
    parser.add_argument("--top", required=True)
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--units", nargs="*", default=[],
                        help="instances of the top that must hold at least one TMR register")
    parser.add_argument("--present", nargs="*", default=[],
                        help="modules whose every RTL instance must keep flip-flops in the netlist")
    parser.add_argument("--report", required=True, help="every table, with one line per storage instance")
    args = parser.parse_args()

    flops = liberty_flops(args.liberty)
    leaves, kept = netlist_flops(parse_netlist(args.netlist), args.top)
    leaves = [path for path, kind in leaves if kind in flops]
    instances = rtl_instances(args.ast, args.top)
    counts = {}
    for path in leaves:
        parts = path.split(".")
        for depth in range(1, len(parts)):
            prefix = ".".join(parts[:depth])
            counts[prefix] = counts.get(prefix, 0) + 1
    failures = 0
    shown, details = [], []

    # TMR registers, three full copies each
    registers = sorted((i for i in instances if i.module == "evr_tmr_reg"), key=lambda i: i.path)
    shown.append(f"{'register':40} {'width':>5} {'copy0':>5} {'copy1':>5} {'copy2':>5}  result")
    for register in registers:
        width = register.parameter("WIDTH")
        found = [counts.get(f"{register.path}.{copy}", 0) for copy in COPY_NAMES]
        good = found == [width] * 3
        failures += not good
        shown.append(f"{register.path:40} {width:5} " + " ".join(f"{n:5}" for n in found) + f"  {verdict(good)}")
    for unit in args.units + ([] if registers else ["the design"]):
        if not any(r.path.startswith(unit + ".") for r in registers):
            shown.append(f"{unit}: no TMR register found in the RTL  FAIL")
            failures += 1
    bits = sum(r.parameter("WIDTH") for r in registers)
    shown.append(f"{len(registers)} TMR registers, {bits} bits, {3 * bits} flip-flops expected")

    # configuration copies, derived pairs and signatures, each its own storage
    has_shadow = any(i.module == "evr_rpr" for i in instances)
    roles = {role: [0, 0, 0, []] for role in ["copy_a", "copy_b", "signature"]
             + (["derived_a", "derived_b"] if has_shadow else [])}
    details.append(f"\n{'storage':56} {'role':10} {'bits':>4} {'flops':>5}  result")
    for instance in sorted((i for i in instances if i.module == "evr_regs_copy"), key=lambda i: i.path):
        role, expected = storage_role(instance)
        found = counts.get(instance.path, 0)
        entry = roles.setdefault(role, [0, 0, 0, []])
        entry[0] += 1
        entry[1] += expected
        entry[2] += found
        if found != expected:
            entry[3].append(f"  {instance.path}: {found} flip-flops for {expected} bits  FAIL")
        details.append(f"{instance.path:56} {role:10} {expected:4} {found:5}  {verdict(found == expected)}")
    shown.append(f"\n{'storage role':14} {'instances':>9} {'bits':>6} {'flops':>6}  result")
    for role, (number, expected, found, bad) in sorted(roles.items()):
        good = number > 0 and not bad
        failures += not good
        shown.append(f"{role:14} {number:9} {expected:6} {found:6}  {verdict(good)}")
        shown.extend(bad)

    # units that synthesis must not remove
    shown.append(f"\n{'unit':40} {'module':12} {'flops':>6}  result")
    for module in args.present:
        units = [i for i in instances if i.module == module]
        if not units:
            shown.append(f"{'-':40} {module:12} {0:6}  FAIL (not in the RTL)")
            failures += 1
        for unit in units:
            found = counts.get(unit.path, 0)
            failures += not found
            shown.append(f"{unit.path:40} {module:12} {found:6}  {verdict(found)}")

    # shadow channels: each its own module, with every register kept in both
    channels = sorted(i.path for i in instances if i.module == "evr_rpr_chan")
    if channels or has_shadow:
        shown.append(f"\n{'shadow channel':40} {'module':>6} {'flops':>6} "
                     + " ".join(f"{name:>6}" for name in CHANNEL_STATE) + "  result")
        if len(channels) != 2:
            shown.append(f"{len(channels)} shadow channels found in the RTL, 2 expected  FAIL")
            failures += 1
        found = {channel: {} for channel in channels}
        for path in leaves:
            for channel in channels:
                if path.startswith(channel + "."):
                    # the register of a flop name such as integ[3]$_DFF_PN0_
                    name = re.split(r"[\[$]", path.rsplit(".", 1)[-1], maxsplit=1)[0]
                    found[channel][name] = found[channel].get(name, 0) + 1
        for channel in channels:
            state = [found[channel].get(name, 0) for name in CHANNEL_STATE]
            good = channel in kept and state == list(CHANNEL_STATE.values())
            failures += not good
            shown.append(f"{channel:40} {'kept' if channel in kept else 'flat':>6} "
                         f"{sum(found[channel].values()):6} " + " ".join(f"{n:6}" for n in state)
                         + f"  {verdict(good)}")
        # a register whose flops sit in one channel only was joined with the
        # other channel's equal register
        if len(channels) == 2:
            first, second = found[channels[0]], found[channels[1]]
            details.append(f"\n{'channel register':24} " + " ".join(f"{c:>28}" for c in channels))
            for name in sorted(set(first) | set(second)):
                details.append(f"{name:24} {first.get(name, 0):28} {second.get(name, 0):28}")
                if (name in first) != (name in second):
                    shown.append(f"  {name}: {first.get(name, 0)} flip-flops in {channels[0]}, "
                                 f"{second.get(name, 0)} in {channels[1]}  FAIL")
                    failures += 1

    shown.append(f"{failures} failing")
    text = "\n".join(shown) + "\n"
    sys.stdout.write(text)
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write(text + "\n".join(details) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
