#!/usr/bin/env python3
# =============================================================================
# borders.py : whole-path slack of the top and of each border
# =============================================================================

import argparse
import pathlib
import sys

from summary import table

DESIGN_FIELDS = ["top", "worst_ps", "failing", "start", "end"]


def names(path):
    """First word of every line that is not a comment."""
    found = []
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            found.append(words[0])
    return found


def sections(text):
    """Lines of each === section, and the lines outside any section."""
    parts = {}
    outside = []
    current = None
    for line in text.splitlines():
        if line.startswith("=== "):
            if line == "=== end":
                if current is None:
                    raise ValueError("end without a section")
                current = None
            else:
                current = line[4:]
                if current in parts:
                    raise ValueError(f"section {current} twice")
                parts[current] = []
            continue
        if current is None:
            outside.append(line)
        else:
            parts[current].append(line)
    if current is not None:
        raise ValueError(f"section {current} has no end")
    return parts, outside


def read_run(folder, borders):
    """Design figures and border lines of one neighbourhood, or a reason."""
    status = folder / "status.txt"
    if not status.is_file():
        return None, "did not run"
    if status.read_text().strip() != "pass":
        return None, status.read_text().strip()
    report = folder / "timing.txt"
    if not report.is_file():
        return None, "timing report missing"
    try:
        parts, outside = sections(report.read_text())
    except ValueError as error:
        return None, f"timing report unparsed ({error})"
    if "design" not in parts or "borders" not in parts:
        return None, "timing report section missing"

    design = {}
    for line in parts["design"]:
        words = line.split()
        if len(words) != 2 or words[0] not in DESIGN_FIELDS or words[0] in design:
            return None, f"unparsed design line {line!r}"
        design[words[0]] = words[1]
    if sorted(design) != sorted(DESIGN_FIELDS):
        return None, "design section incomplete"
    try:
        design["worst_ps"] = float(design["worst_ps"])
        design["failing"] = int(design["failing"])
    except ValueError:
        return None, "design figures unparsed"

    rows = {}
    for line in parts["borders"]:
        words = line.split()
        if len(words) != 5 or not words[1].isdigit() or words[0] in rows:
            return None, f"unparsed border line {line!r}"
        name, pins, worst, start, end = words
        if worst in ("none", "untimed"):
            rows[name] = None
            continue
        try:
            rows[name] = (float(worst), int(pins), start, end)
        except ValueError:
            return None, f"unparsed border line {line!r}"
    if list(rows) != borders:
        return None, "border section does not follow the border file"

    ports = {}
    for line in parts.get("ports", []):
        words = line.split()
        if len(words) != 7 or not words[3].isdigit() or (words[0], words[1]) in ports:
            return None, f"unparsed port line {line!r}"
        unit, port, kind, pins, slack, figure, budget = words
        try:
            budget = float(budget)
            if slack in ("none", "untimed"):
                ports[(unit, port)] = (kind, budget, slack)
            else:
                ports[(unit, port)] = (kind, budget, float(slack), float(figure))
        except ValueError:
            return None, f"unparsed port line {line!r}"
    if "ports" not in parts:
        return None, "port section missing"

    for line in outside:
        words = line.split()
        if len(words) != 2 or words[0] != "seconds" or not words[1].isdigit():
            return None, f"unparsed line {line!r}"
    if not any(line.startswith("seconds") for line in outside):
        return None, "run time missing"
    return (design, rows, ports), ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path, help="timing folder, one subfolder a neighbourhood")
    parser.add_argument("neighbourhoods", type=pathlib.Path)
    parser.add_argument("borders", type=pathlib.Path)
    args = parser.parse_args()

    hoods = names(args.neighbourhoods)
    borders = names(args.borders)
    failures = 0
    text = ""

    # Neighbourhoods
    runs = {}
    rows = []
    for hood in hoods:
        run, reason = read_run(args.folder / hood, borders)
        if run is None:
            rows.append([hood, "-", "-", "-", f"FAIL {reason}"])
            failures += 1
            continue
        runs[hood] = run
        design = run[0]
        verdict = "met" if design["worst_ps"] >= 0 else "FAIL negative slack"
        failures += design["worst_ps"] < 0
        rows.append([hood, f"{design['worst_ps']:.1f}", design["failing"], design["end"], verdict])
    text += "Whole paths by neighbourhood, slow corner, no wire load\n"
    text += table(["neighbourhood", "worst slack (ps)", "failing ends", "worst end", "result"], rows)

    # Borders, worst over the neighbourhoods
    rows = []
    for border in borders:
        timed = [(values[0], hood, values) for hood, (_, lines, _) in runs.items()
                 if (values := lines.get(border)) is not None]
        if not timed:
            rows.append([border, "-", "-", "-", "FAIL not timed"])
            failures += 1
            continue
        worst, hood, (_, _, start, end) = min(timed, key=lambda entry: entry[0])
        verdict = "met" if worst >= 0 else "FAIL negative slack"
        failures += worst < 0
        rows.append([border, f"{worst:.1f}", hood, f"{start} -> {end}", verdict])
    text += "\nWhole paths across each border, worst over the neighbourhoods\n"
    text += table(["border", "worst slack (ps)", "neighbourhood", "path", "result"], rows)

    if len(runs) == len(hoods):
        worst = min(run[0]["worst_ps"] for run in runs.values())
        text += f"\ntop: worst whole-path slack {worst:.1f} ps\n"
    else:
        text += "\ntop: FAIL not every neighbourhood was timed\n"

    # Layout budgets of the unit ports against the top. A port with no pin in
    # any neighbourhood fails, and one whose loads are all untimed (a port read
    # only by assertions, say) is listed as such.
    keys = []
    for run in runs.values():
        for key in run[2]:
            if key not in keys:
                keys.append(key)
    rows = []
    for key in keys:
        entries = [run[2][key] for run in runs.values() if key in run[2]]
        kind, budget = entries[0][0], entries[0][1]
        timed = [entry for entry in entries if len(entry) == 4]
        if all(entry[2] == "none" for entry in entries):
            rows.append([*key, kind, "-", "-", f"{budget:.0f}", "FAIL no pins"])
            failures += 1
            continue
        if not timed:
            rows.append([*key, kind, "-", "-", f"{budget:.0f}", "untimed"])
            continue
        slack = min(entry[2] for entry in timed)
        figure = max(entry[3] for entry in timed)
        # An equalizer port keeps the specification's delay, and what its
        # figure adds is the driving cell's delay into the unit's own load.
        if figure <= budget:
            verdict = "within budget"
        elif kind == "host":
            verdict = "specification's delay"
        else:
            verdict = "budget below the top"
        rows.append([*key, kind, f"{slack:.1f}", f"{figure:.1f}", f"{budget:.0f}", verdict])
    if rows:
        text += "\nLayout port budgets against the top\n"
        text += table(["unit", "port", "kind", "worst slack (ps)", "top figure (ps)", "budget (ps)", "result"],
                      sorted(rows))

    (args.folder / "summary.txt").write_text(text)
    print(text, end="")
    print(f"synth-timing: {failures} failed" if failures else "synth-timing: all passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
