#!/usr/bin/env python3
# =============================================================================
# xor_arcs.py : fast-corner XOR2 and XNOR2 arcs that the timer drops
# =============================================================================

import argparse
import gzip
import re
import sys

CELL = re.compile(r"^\s*cell\s*\(\s*\"?((?:XOR2|XNOR2)\w*)\"?\s*\)")
PIN = re.compile(r"^\s*pin\s*\(\s*\"?(\w+)\"?\s*\)")
TIMING = re.compile(r"^\s*timing\s*\(\s*\)")
RELATED = re.compile(r"^\s*related_pin\s*:\s*\"(\w+)\"")
WHEN = re.compile(r"^\s*when\s*:\s*\"([^\"]*)\"")
SENSE = re.compile(r"^\s*timing_sense\s*:\s*(\w+)")
TABLE = re.compile(r"^\s*(cell_rise|cell_fall)\s*\(")
VALUES = re.compile(r"^\s*values\s*\(")


class Unparsed(Exception):
    pass


def read_arcs(path):
    opener = gzip.open if path.endswith(".gz") else open
    arcs = []
    cell = pin = arc = table = None
    numbers = None
    with opener(path, "rt") as handle:
        for line in handle:
            if match := CELL.match(line):
                cell, pin, arc = match.group(1), None, None
                continue
            if cell is None:
                continue
            if re.match(r"^\s*cell\s*\(", line):
                cell = None
                continue
            if match := PIN.match(line):
                pin, arc = match.group(1), None
            elif TIMING.match(line) and pin == "Y":
                arc = {"cell": cell, "when": "", "tables": {}}
                arcs.append(arc)
            elif arc is None:
                continue
            elif match := RELATED.match(line):
                arc["input"] = match.group(1)
            elif match := WHEN.match(line):
                arc["when"] = match.group(1)
            elif match := SENSE.match(line):
                arc["sense"] = match.group(1)
            elif match := TABLE.match(line):
                table = match.group(1)
            elif table and VALUES.match(line):
                numbers = []
            if numbers is not None:
                numbers += [float(word) for word in re.findall(r"-?\d+\.\d*(?:e-?\d+)?", line.split("values", 1)[-1])]
                if ");" in line:
                    arc["tables"][table] = numbers
                    table, numbers = None, None
    return arcs


def excess_by_arc(library):
    """Largest amount by which a kept conditional arc is slower than the
    dropped unconditional arc, by cell and input, or the reason it cannot be
    told."""
    arcs = read_arcs(library)
    if not arcs:
        raise Unparsed(f"no XOR2 or XNOR2 arc in {library}")
    result = {}
    for key in sorted({(arc["cell"], arc.get("input")) for arc in arcs}):
        group = [arc for arc in arcs if (arc["cell"], arc.get("input")) == key]
        plain = [arc for arc in group if not arc["when"]]
        kept = [arc for arc in group if arc["when"]]
        if len(plain) != 1 or not kept:
            result[key] = f"{len(plain)} unconditional and {len(kept)} conditional arcs"
            continue
        excess = 0.0
        for table in ("cell_rise", "cell_fall"):
            reference = plain[0]["tables"].get(table)
            if not reference:
                excess = f"no {table} in the unconditional arc"
                break
            for arc in kept:
                values = arc["tables"].get(table)
                if values is None:
                    continue
                if len(values) != len(reference):
                    excess = f"{table} tables of unlike size"
                    break
                excess = max(excess, max(v - r for v, r in zip(values, reference)))
            if isinstance(excess, str):
                break
        result[key] = excess
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("library", help="fast-corner Liberty file with the XOR2 and XNOR2 cells")
    args = parser.parse_args()
    try:
        result = excess_by_arc(args.library)
    except (Unparsed, OSError, ValueError) as error:
        print(f"FAIL {error}")
        return 1
    for (cell, pin), excess in result.items():
        if isinstance(excess, str):
            print(f"{cell:22s} {pin}->Y  unread: {excess}")
        else:
            print(f"{cell:22s} {pin}->Y  kept arcs at most {excess:.2f} ps slower than the dropped arc")
    return 0


if __name__ == "__main__":
    sys.exit(main())
