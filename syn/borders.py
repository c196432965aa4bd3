#!/usr/bin/env python3
# =============================================================================
# borders.py : whole-path slack of the top and of each border
# =============================================================================

import argparse
import pathlib
import sys

from summary import table

DESIGN_FIELDS = ["top", "worst", "failing"]
RESET_TARGETS = ["port", "clock_gates", "all"]
OUTSIDE_FIELDS = {"route_ps": float, "routes": int, "seconds": int}
TOLERANCE = 0.5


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


def read_path(words):
    """Slack, borders crossed (None where unknown), start and end."""
    slack, crossed, start, end = words
    return float(slack), (int(crossed) if crossed.isdigit() else None), start, end


def read_design(lines):
    design = {}
    for line in lines:
        words = line.split()
        if not words or words[0] not in DESIGN_FIELDS or words[0] in design:
            raise ValueError(f"unparsed design line {line!r}")
        if words[0] == "worst":
            if len(words) != 5:
                raise ValueError(f"unparsed design line {line!r}")
            design["worst"] = read_path(words[1:])
        elif len(words) != 2:
            raise ValueError(f"unparsed design line {line!r}")
        else:
            design[words[0]] = words[1]
    if sorted(design) != sorted(DESIGN_FIELDS):
        raise ValueError("design section incomplete")
    design["failing"] = int(design["failing"])
    return design


def read_borders(lines, borders):
    rows = {}
    for line in lines:
        words = line.split()
        if len(words) != 6 or not words[1].isdigit() or words[0] in rows:
            raise ValueError(f"unparsed border line {line!r}")
        if words[2] in ("none", "untimed"):
            rows[words[0]] = None
        else:
            rows[words[0]] = read_path(words[2:])
    if list(rows) != borders:
        raise ValueError("border section does not follow the border file")
    return rows


def read_reset(lines):
    """Worst path of each reset row, and the arrival at the reset port of each
    unit row. None stands for a row that found no path or no arrival."""
    rows = {}
    arrivals = {}
    for line in lines:
        words = line.split()
        if len(words) != 7 or not words[1].isdigit() or words[0] in rows:
            raise ValueError(f"unparsed reset line {line!r}")
        try:
            rows[words[0]] = None if words[2] in ("none", "untimed") else read_path(words[2:6])
            if words[6] != "-":
                arrivals[words[0]] = None if words[6] in ("none", "untimed") else float(words[6])
        except ValueError:
            raise ValueError(f"unparsed reset line {line!r}") from None
    for name in RESET_TARGETS:
        if name not in rows:
            raise ValueError(f"reset section has no {name} line")
    return rows, arrivals


def read_unbordered(lines):
    """Unit ports whose pins no border names."""
    ports = []
    for line in lines:
        words = line.split()
        if len(words) != 1 or "/" not in words[0]:
            raise ValueError(f"unparsed unbordered line {line!r}")
        ports.append(words[0])
    return ports


def read_macros(lines):
    """Worst path into and out of each macro, None where untimed."""
    rows = {}
    for line in lines:
        words = line.split()
        if len(words) != 6 or words[1] not in ("in", "out") or (words[0], words[1]) in rows:
            raise ValueError(f"unparsed macro line {line!r}")
        rows[(words[0], words[1])] = None if words[2] == "none" else read_path(words[2:])
    return rows


def read_failing(lines):
    """Worst path of every end that misses after routes, with its units."""
    rows = []
    for line in lines:
        words = line.split()
        if len(words) != 5:
            raise ValueError(f"unparsed failing end line {line!r}")
        try:
            rows.append((*read_path(words[:4]), words[4]))
        except ValueError:
            raise ValueError(f"unparsed failing end line {line!r}") from None
    return rows


def read_run(folder, borders):
    """Figures of one neighbourhood, or a reason."""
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
    for name in ("design", "borders", "ports", "routed_design", "routed_borders", "unbordered", "macros",
                 "routed_macros", "routed_failing", "reset", "routed_reset"):
        if name not in parts:
            return None, f"timing report has no {name} section"

    try:
        run = {
            "design": read_design(parts["design"]),
            "routed_design": read_design(parts["routed_design"]),
            "borders": read_borders(parts["borders"], borders),
            "routed_borders": read_borders(parts["routed_borders"], borders),
            "unbordered": read_unbordered(parts["unbordered"]),
            "macros": read_macros(parts["macros"]),
            "routed_macros": read_macros(parts["routed_macros"]),
            "failing_ends": read_failing(parts["routed_failing"]),
        }
        run["reset"], run["reset_arrival"] = read_reset(parts["reset"])
        run["routed_reset"], run["routed_reset_arrival"] = read_reset(parts["routed_reset"])
    except ValueError as error:
        return None, str(error)
    if len(run["failing_ends"]) != run["routed_design"]["failing"]:
        return None, "failing ends listed do not match their count"
    if list(run["macros"]) != list(run["routed_macros"]):
        return None, "macro sections differ"
    if list(run["reset"]) != list(run["routed_reset"]) or list(run["reset_arrival"]) != list(run["routed_reset_arrival"]):
        return None, "reset sections differ"

    ports = {}
    for line in parts["ports"]:
        words = line.split()
        if len(words) != 7 or not words[3].isdigit() or (words[0], words[1]) in ports:
            return None, f"unparsed port line {line!r}"
        unit, port, kind, pins, slack, figure, budget = words
        try:
            budget = None if budget == "-" else float(budget)
            if slack in ("none", "untimed"):
                ports[(unit, port)] = (kind, budget, slack)
            else:
                ports[(unit, port)] = (kind, budget, float(slack), float(figure))
        except ValueError:
            return None, f"unparsed port line {line!r}"
    run["ports"] = ports

    for line in outside:
        words = line.split()
        if len(words) != 2 or words[0] not in OUTSIDE_FIELDS or words[0] in run:
            return None, f"unparsed line {line!r}"
        try:
            run[words[0]] = OUTSIDE_FIELDS[words[0]](words[1])
        except ValueError:
            return None, f"unparsed line {line!r}"
    for name in OUTSIDE_FIELDS:
        if name not in run:
            return None, f"{name} missing"
    if run["routes"] <= 0:
        return None, "no route added"
    return run, ""


def left(path, route):
    """Slack of a path once a route is taken for each border it crosses."""
    return path[0] - route * path[1]


def label(path):
    return f"{path[2]} -> {path[3]}"


def judge_paths(names, runs, section, routed_section, route):
    """Rows of the worst and binding path of each name over the neighbourhoods,
    the failures among them, and the binding path of each name that passed
    its checks."""
    rows = []
    failures = 0
    bindings = {}
    for name in names:
        worst = [(path, hood) for hood, run in runs.items() if (path := run[section][name]) is not None]
        binding = [(path, hood) for hood, run in runs.items() if (path := run[routed_section][name]) is not None]
        if not worst or not binding:
            rows.append([name] + ["-"] * 7 + ["FAIL not timed"])
            failures += 1
            continue
        unknown = [hood for path, hood in worst + binding if path[1] is None]
        worst, worst_hood = min(worst, key=lambda entry: entry[0][0])
        binding, binding_hood = min(binding, key=lambda entry: entry[0][0])
        if unknown:
            rows.append([name, f"{worst[0]:.1f}", "?", "-", "-", "-", ", ".join(sorted(set(unknown))),
                         label(worst), "FAIL borders crossed unknown"])
            failures += 1
            continue
        worst_left = left(worst, route)
        raw = binding[0] + route * binding[1]
        same = (binding[2:] == worst[2:] and binding[1] == worst[1] and abs(raw - worst[0]) <= TOLERANCE)
        if binding[0] > worst_left + TOLERANCE or raw < worst[0] - TOLERANCE:
            verdict = "FAIL routes missing"
        elif binding[0] < 0:
            verdict = "FAIL negative slack after routes"
        else:
            verdict = "met"
        failures += verdict != "met"
        bindings[name] = (worst, binding, raw)
        rows.append([name, f"{worst[0]:.1f}", worst[1], f"{worst_left:.1f}",
                     f"{binding[0]:.1f}", binding[1], worst_hood if same or worst_hood == binding_hood else f"{worst_hood}, {binding_hood}",
                     label(worst) if same else f"{label(worst)}; binding {label(binding)} at {raw:.1f}",
                     verdict])
    return rows, failures, bindings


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
    routes = set()
    for hood in hoods:
        run, reason = read_run(args.folder / hood, borders)
        if run is None:
            rows.append([hood, "-", "-", "-", "-", "-", f"FAIL {reason}"])
            failures += 1
            continue
        runs[hood] = run
        routes.add(run["route_ps"])
        worst = run["design"]["worst"]
        least = run["routed_design"]["worst"]
        if worst[1] is None or least[1] is None:
            verdict = "FAIL borders crossed unknown"
        elif least[0] > left(worst, run["route_ps"]) + TOLERANCE:
            verdict = "FAIL routes missing on the worst path"
        elif least[0] < 0 or run["routed_design"]["failing"] > 0:
            verdict = "FAIL negative slack after routes"
        else:
            verdict = "met"
        failures += verdict != "met"
        rows.append([hood, f"{worst[0]:.1f}", "?" if worst[1] is None else worst[1], f"{least[0]:.1f}",
                     "?" if least[1] is None else least[1], run["routed_design"]["failing"], verdict])
    text += "Whole paths by neighbourhood, slow corner, no wires, one route a border\n"
    text += table(["neighbourhood", "worst slack (ps)", "crossed", "least after routes (ps)", "crossed",
                   "failing ends", "result"], rows)
    if len(routes) > 1:
        text += "FAIL the neighbourhoods took different routes\n"
        failures += 1
    route = min(routes) if routes else 0.0

    # Borders, worst and binding path over the neighbourhoods. The binding
    # path leaves the least slack after its routes, which may be a path with
    # more slack that crosses more borders.
    rows, failed, _ = judge_paths(borders, runs, "borders", "routed_borders", route)
    failures += failed
    text += "\nWhole paths across each border, worst and binding path over the neighbourhoods\n"
    text += table(["border", "worst slack (ps)", "crossed", "left (ps)", "binding left (ps)", "crossed",
                   "neighbourhood", "path", "result"], rows)

    if len(runs) == len(hoods):
        worst = min((run["design"]["worst"] for run in runs.values()), key=lambda path: path[0])
        least = min((run["routed_design"]["worst"] for run in runs.values()), key=lambda path: path[0])
        text += (f"\ntop: least slack after routes {least[0]:.1f} ps, {least[1]} borders, {label(least)}; "
                 f"worst whole-path slack {worst[0]:.1f} ps\n")
    else:
        text += "\ntop: FAIL not every neighbourhood was timed\n"

    # Reset, worst and binding path over the neighbourhoods, from the reset
    # port into the reset register, and from that register through the reset
    # port of each unit, into the clock gate enables and over all its ends,
    # with the latest arrival at each unit's reset port. Every neighbourhood
    # must list the same rows.
    listed = {tuple(run["reset"]) for run in runs.values()}
    targets = list(listed.pop()) if len(listed) == 1 else []
    if len(listed) > 0:
        text += "\nreset: FAIL the neighbourhoods list different reset rows\n"
        failures += 1
    elif targets:
        rows, failed, bindings = judge_paths(targets, runs, "reset", "routed_reset", route)
        failures += failed
        for row in rows:
            if not any(row[0] in run["reset_arrival"] for run in runs.values()):
                row[-1:-1] = ["-", "-"]
                continue
            arrival = [value for run in runs.values() if (value := run["reset_arrival"].get(row[0])) is not None]
            routed = [value for run in runs.values() if (value := run["routed_reset_arrival"].get(row[0])) is not None]
            if arrival and routed:
                row[-1:-1] = [f"{max(arrival):.1f}", f"{max(routed):.1f}"]
                continue
            row[-1:-1] = ["-", "-"]
            if not row[-1].startswith("FAIL"):
                row[-1] = "FAIL arrival not timed"
                failures += 1
        text += "\nWhole paths from the reset, worst and binding path over the neighbourhoods\n"
        text += table(["reset row", "worst slack (ps)", "crossed", "left (ps)", "binding left (ps)", "crossed",
                       "neighbourhood", "path", "arrival (ps)", "after routes (ps)", "result"], rows)
        for name, title in (("port", "reset port"), ("all", "reset register")):
            if name in bindings:
                worst, binding, raw = bindings[name]
                text += (f"\n{title}: least slack after routes {binding[0]:.1f} ps, {binding[1]} borders, "
                         f"{label(binding)} ({raw:.1f} ps without routes); worst slack {worst[0]:.1f} ps, "
                         f"{worst[1]} borders, {label(worst)}\n")
    elif len(runs) == len(hoods):
        text += "\nreset: FAIL no neighbourhood timed the reset\n"
        failures += 1

    # Every unit keeps its netlist in at least one neighbourhood
    kept = {}
    for hood in hoods:
        listing = args.folder / hood / "units.txt"
        if not listing.is_file():
            continue
        for line in listing.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and words[0] in ("netlist", "boxed"):
                kept[words[1]] = kept.get(words[1], False) or words[0] == "netlist"
    never = sorted(unit for unit, netlist in kept.items() if not netlist)
    if never:
        text += "\nUnits boxed in every neighbourhood\n"
        text += table(["unit", "result"], [[unit, "FAIL never timed whole"] for unit in never])
        failures += len(never)

    # Ends that miss after routes, worst path of each over the neighbourhoods
    ends = {}
    for hood, run in runs.items():
        for entry in run["failing_ends"]:
            if entry[3] not in ends or entry[0] < ends[entry[3]][0][0]:
                ends[entry[3]] = (entry, hood)
    if ends:
        rows = [[f"{entry[0]:.1f}", "?" if entry[1] is None else entry[1], entry[2], entry[3], entry[4], hood]
                for entry, hood in sorted(ends.values(), key=lambda item: item[0][0])]
        text += "\nEnds with negative slack after routes, worst path of each\n"
        text += table(["slack (ps)", "crossed", "start", "end", "units", "neighbourhood"], rows)

    # Unit ports that no border names
    unbordered = sorted({port for run in runs.values() for port in run["unbordered"]})
    if unbordered:
        text += "\nUnit ports that cross a border and are named by no line of the border file\n"
        text += table(["port", "result"], [[port, "FAIL not in the border file"] for port in unbordered])
        failures += len(unbordered)

    # Macros, worst path into and out of each over the neighbourhoods
    keys = []
    for run in runs.values():
        for key in run["macros"]:
            if key not in keys:
                keys.append(key)
    rows = []
    for key in keys:
        worst = [path for run in runs.values() if (path := run["macros"].get(key)) is not None]
        binding = [path for run in runs.values() if (path := run["routed_macros"].get(key)) is not None]
        if not worst or not binding:
            rows.append([*key, "-", "-", "-", "-", "-", "FAIL untimed"])
            failures += 1
            continue
        worst = min(worst, key=lambda path: path[0])
        binding = min(binding, key=lambda path: path[0])
        if worst[1] is None or binding[1] is None:
            verdict = "FAIL borders crossed unknown"
        elif binding[0] < 0:
            verdict = "FAIL negative slack after routes"
        else:
            verdict = "met"
        failures += verdict != "met"
        rows.append([*key, f"{worst[0]:.1f}", f"{binding[0]:.1f}", "?" if binding[1] is None else binding[1],
                     label(worst), label(binding), verdict])
    if len(runs) == len(hoods) and not rows:
        rows.append(["-", "-", "-", "-", "-", "-", "-", "FAIL no macro in the netlist"])
        failures += 1
    text += "\nMacros, worst path in and out over the neighbourhoods\n"
    text += table(["macro", "side", "worst slack (ps)", "least after routes (ps)", "crossed", "worst path",
                   "binding path", "result"], rows)

    # Layout budgets of the unit ports against the top. A port with no pin in
    # any neighbourhood or with no budget fails, and one whose loads are all
    # untimed (a port read only by assertions, say) is listed as such, but
    # the reset must reach its loads in every unit.
    keys = []
    for run in runs.values():
        for key in run["ports"]:
            if key not in keys:
                keys.append(key)
    rows = []
    for key in keys:
        entries = [run["ports"][key] for run in runs.values() if key in run["ports"]]
        kind, budget = entries[0][0], entries[0][1]
        shown = "-" if budget is None else f"{budget:.0f}"
        timed = [entry for entry in entries if len(entry) == 4]
        if all(entry[2] == "none" for entry in entries):
            rows.append([*key, kind, "-", "-", shown, "FAIL no pins"])
            failures += 1
            continue
        if not timed:
            untimed = "FAIL untimed" if key[1] == "i_rst_n" else "untimed"
            failures += untimed != "untimed"
            rows.append([*key, kind, "-", "-", shown, untimed])
            continue
        slack = min(entry[2] for entry in timed)
        figure = max(entry[3] for entry in timed)
        # An equalizer port keeps the specification's delay, and what its
        # figure adds is the driving cell's delay into the unit's own load.
        if budget is None:
            verdict = "FAIL no layout budget"
            failures += 1
        elif figure <= budget:
            verdict = "within budget"
        elif kind == "host":
            verdict = "specification's delay"
        else:
            verdict = "budget below the top"
        rows.append([*key, kind, f"{slack:.1f}", f"{figure:.1f}", shown, verdict])
    if len(runs) == len(hoods) and not rows:
        rows.append(["-", "-", "-", "-", "-", "-", "FAIL no port figures"])
        failures += 1
    text += "\nTop figures of the unit ports against their layout budgets\n"
    text += table(["unit", "port", "kind", "worst slack (ps)", "top figure (ps)", "budget (ps)", "result"],
                  sorted(rows))

    verdict = f"fail: {failures} failed" if failures else "pass"
    (args.folder / "summary.txt").write_text(text)
    (args.folder / "status.txt").write_text(verdict + "\n")
    print(text, end="")
    print(f"synth-timing: {failures} failed" if failures else "synth-timing: all passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
