#!/usr/bin/env python3
# =============================================================================
# neighbourhood.py : hierarchical netlist with chosen units boxed
# =============================================================================

import argparse
import re
import sys

MODULE = re.compile(r"^module (\S+)\(")
INSTANCE = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")
PORT = re.compile(r"^  (input|output|inout) ")


def read_modules(path):
    """Module name to its lines, in the order of the file."""
    modules = {}
    name = None
    lines = []
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if line == "endmodule":
                modules[name] = lines
                name = None
    if name is not None:
        raise SystemExit(f"neighbourhood.py: module {name} has no end")
    return modules


def instances(lines, modules):
    """(line index, module, instance name) of every module instance."""
    found = []
    for index, line in enumerate(lines):
        match = INSTANCE.match(line)
        if match and match.group(1) in modules:
            found.append((index, match.group(1), match.group(2).strip().lstrip("\\")))
    return found


def stub(name, lines):
    """Ports of a module and nothing behind them."""
    header = []
    for line in lines:
        header.append(line)
        if line.endswith(");"):
            break
    ports = [line for line in lines if PORT.match(line)]
    header[0] = header[0].replace(f"module {name}(", f"module {name}__boxed(", 1)
    return header + ports + ["endmodule"]


def pattern(text):
    """Instance path pattern in which only * is a wildcard."""
    return re.compile("".join(".*" if part == "*" else re.escape(part) for part in re.split(r"(\*)", text)) + "$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("output")
    parser.add_argument("rules", nargs="+",
                        help="unit instance paths that keep their netlists, or with a leading ! that are boxed; "
                             "the last rule that matches a path decides")
    args = parser.parse_args()

    modules = read_modules(args.netlist)
    if args.top not in modules:
        raise SystemExit(f"neighbourhood.py: no module {args.top}")
    rules = [(not text.startswith("!"), pattern(text.lstrip("!"))) for text in args.rules]
    used = [False] * len(rules)

    # Walk the units from the top
    uses = {}
    for lines in modules.values():
        for _, module, _ in instances(lines, modules):
            uses[module] = uses.get(module, 0) + 1
    needed = {args.top}
    boxed = set()
    edits = {}
    pending = [(args.top, "")]
    while pending:
        module, prefix = pending.pop()
        for index, child, name in instances(modules[module], modules):
            path = prefix + name
            hits = [number for number, (_, rule) in enumerate(rules) if rule.match(path)]
            for number in hits:
                used[number] = True
            real = bool(hits) and rules[hits[-1]][0]
            if real:
                needed.add(child)
                if instances(modules[child], modules):
                    # Boxing below a module placed twice would box every copy.
                    if uses[child] > 1:
                        raise SystemExit(f"neighbourhood.py: {child} holds units and is placed {uses[child]} times")
                    pending.append((child, path + "/"))
            else:
                boxed.add(child)
                edits.setdefault(module, {})[index] = child
            print(f"{'netlist' if real else 'boxed  '} {path}")

    unused = [text for text, hit in zip(args.rules, used) if not hit]
    if unused:
        raise SystemExit(f"neighbourhood.py: no instance matches {' '.join(unused)}")

    # Write the kept modules and the boxes
    with open(args.output, "w") as handle:
        for child in sorted(boxed):
            handle.write("\n".join(stub(child, modules[child])) + "\n\n")
        for module, lines in modules.items():
            if module not in needed:
                continue
            for index, child in edits.get(module, {}).items():
                lines[index] = lines[index].replace(f"  {child} ", f"  {child}__boxed ", 1)
            handle.write("\n".join(lines) + "\n\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
