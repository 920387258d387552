#!/usr/bin/env python3
"""Check that every TMR register of the RTL keeps three full copies in a gate netlist."""

import argparse
import gzip
import json
import re
import sys

TMR_MODULE = "evr_tmr_reg"
COPY_NAMES = ("u_copy0", "u_copy1", "u_copy2")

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


def copy_flop_counts(modules, top, flops):
    """Flip-flops per (register path, copy), from kept copy instances or flat names alike."""
    copy_re = re.compile(r"^(.*)\.(" + "|".join(COPY_NAMES) + r")\.")
    counts = {}
    for path, kind in leaf_instances(modules, top):
        if kind not in flops:
            continue
        match = copy_re.match(path)
        if match:
            key = (match.group(1), match.group(2))
            counts[key] = counts.get(key, 0) + 1
    return counts


def tmr_instances(ast_path, top):
    """(path below the top, WIDTH) of every TMR register in the elaborated RTL."""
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

    def walk(members, prefix):
        for member in members:
            if not isinstance(member, dict):
                continue
            kind = member.get("kind")
            if kind == "Instance":
                body = body_of(member)
                path = f"{prefix}{member['name']}"
                if body.get("name") == TMR_MODULE:
                    width = None
                    for item in body.get("members", []):
                        if isinstance(item, dict) and item.get("kind") == "Parameter" \
                                and item.get("name") == "WIDTH":
                            width = int(item["value"])
                    if width is None:
                        raise SystemExit(f"error: {ast_path}: no WIDTH on {path}")
                    found.append((path, width))
                else:
                    walk(body.get("members", []), path + ".")
            elif kind == "GenerateBlock":
                if member.get("isUninstantiated"):
                    continue
                name = member.get("name", "")
                walk(member.get("members", []), f"{prefix}{name}." if name else prefix)
            elif kind == "GenerateBlockArray":
                for block in member.get("members", []):
                    if isinstance(block, dict) and not block.get("isUninstantiated"):
                        index = block.get("constructIndex", 0)
                        walk(block.get("members", []), f"{prefix}{member['name']}[{index}].")

    tops = [m for m in ast.get("design", {}).get("members", [])
            if isinstance(m, dict) and m.get("kind") == "Instance" and m.get("name") == top]
    if len(tops) != 1:
        raise SystemExit(f"error: {ast_path}: top {top} not found")
    walk(body_of(tops[0]).get("members", []), "")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--ast", required=True, help="slang --ast-json dump of the same build")
    parser.add_argument("--top", required=True)
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--units", nargs="*", default=[],
                        help="instances of the top that must hold at least one TMR register")
    parser.add_argument("--report", help="write the table here as well")
    args = parser.parse_args()

    flops = liberty_flops(args.liberty)
    if not flops:
        raise SystemExit("error: the Liberty files define no flip-flop")
    modules = parse_netlist(args.netlist)
    counts = copy_flop_counts(modules, args.top, flops)
    expected = tmr_instances(args.ast, args.top)

    lines = [f"{'register':40} {'width':>5} {'copy0':>5} {'copy1':>5} {'copy2':>5}  result"]
    failures = 0
    for path, width in sorted(expected):
        found = [counts.get((path, copy), 0) for copy in COPY_NAMES]
        good = all(count == width for count in found)
        failures += not good
        lines.append(f"{path:40} {width:5} {found[0]:5} {found[1]:5} {found[2]:5}  "
                     f"{'ok' if good else 'FAIL'}")

    for unit in args.units:
        if not any(path.startswith(unit + ".") for path, _ in expected):
            lines.append(f"{unit}: no TMR register found in the RTL  FAIL")
            failures += 1
    if not expected:
        lines.append("no TMR register found in the RTL  FAIL")
        failures += 1

    total_bits = sum(width for _, width in expected)
    lines.append(f"{len(expected)} TMR registers, {total_bits} bits, {3 * total_bits} flip-flops "
                 f"expected; {failures} failing")
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.report:
        with open(args.report, "w", encoding="utf-8") as handle:
            handle.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
