#!/usr/bin/env python3
# =============================================================================
# summary.py : per-unit synthesis results table
# =============================================================================

import argparse
import pathlib
import sys

FIELDS = ["unit", "slack_ps", "sta_ps", "tns_ps", "cells", "flops", "area_um2"]


def read_unit(folder, unit):
    summary = folder / unit / "summary.txt"
    memories = folder / unit / "memories.txt"
    status = folder / unit / "status.txt"

    if not status.is_file() or status.read_text().strip() != "pass":
        reason = status.read_text().strip() if status.is_file() else "did not run"
        return None, reason
    if not summary.is_file() or not memories.is_file():
        return None, "report missing"

    values = {}
    for line in summary.read_text().splitlines():
        words = line.split()
        if len(words) != 2 or words[0] not in FIELDS:
            return None, f"unparsed summary line {line!r}"
        values[words[0]] = words[1]
    if sorted(values) != sorted(FIELDS) or values["unit"] != unit:
        return None, "summary incomplete"

    inferred = []
    for line in memories.read_text().splitlines():
        words = line.split()
        if len(words) != 2 or not words[1].isdigit():
            return None, f"unparsed memory line {line!r}"
        inferred.append((words[0], int(words[1])))
    values["memories"] = inferred

    # 1e30 stands for a design with no timed path
    if abs(float(values["sta_ps"])) >= 1e29:
        return None, "no timed path"
    return values, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    failures = 0
    for unit in args.units:
        values, reason = read_unit(args.folder, unit)
        if values is None:
            rows.append([unit] + ["-"] * 7 + [f"FAIL {reason}"])
            failures += 1
            continue
        slack = float(values["slack_ps"])
        memories = ", ".join(f"{name} ({bits} b)" for name, bits in values["memories"]) or "none"
        verdict = "met" if slack >= 0 else "FAIL negative slack"
        failures += slack < 0
        rows.append([unit, values["slack_ps"], values["sta_ps"], values["tns_ps"], values["cells"],
                     values["flops"], values["area_um2"], memories, verdict])

    header = ["unit", "slack (ps)", "ideal WNS (ps)", "ideal TNS (ps)", "cells", "flip-flops",
              "area (um2)", "memories", "result"]
    widths = [max(len(str(row[column])) for row in rows + [header]) for column in range(len(header))]
    lines = ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    text = "\n".join(lines) + "\n"
    (args.folder / "summary.txt").write_text(text)
    print(text, end="")
    print(f"synth: {len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
