#!/usr/bin/env python3
# =============================================================================
# summary.py : synthesis results of the units and the tops
# =============================================================================

import argparse
import pathlib
import sys

FIELDS = ["unit", "slack_ps", "sta_ps", "tns_ps", "cells", "flops", "area_um2"]
TOP_FIELDS = FIELDS + ["borders"]


def read_time(folder):
    """Wall seconds and peak memory in MB from the time file, or None."""
    path = folder / "time.txt"
    if not path.is_file():
        return None
    words = path.read_text().split()
    # The time file ends in the line of the format; a killed run adds lines
    # before it.
    if len(words) < 2:
        return None
    try:
        seconds, kilobytes = float(words[-2]), int(words[-1])
    except ValueError:
        return None
    return seconds, kilobytes / 1024


def read_run(folder, name, fields):
    summary = folder / "summary.txt"
    memories = folder / "memories.txt"
    status = folder / "status.txt"

    if not status.is_file() or status.read_text().strip() != "pass":
        reason = status.read_text().strip() if status.is_file() else "did not run"
        return None, reason
    if not summary.is_file() or not memories.is_file():
        return None, "report missing"

    values = {}
    for line in summary.read_text().splitlines():
        words = line.split()
        if len(words) != 2 or words[0] not in fields:
            return None, f"unparsed summary line {line!r}"
        values[words[0]] = words[1]
    if sorted(values) != sorted(fields) or values["unit"] != name:
        return None, "summary incomplete"

    inferred = []
    for line in memories.read_text().splitlines():
        words = line.split()
        if len(words) != 2 or not words[1].isdigit():
            return None, f"unparsed memory line {line!r}"
        inferred.append((words[0], int(words[1])))
    values["memories"] = inferred

    measured = read_time(folder)
    if measured is None:
        return None, "run time missing"
    values["seconds"], values["memory_mb"] = measured

    # 1e30 stands for a design with no timed path
    if abs(float(values["sta_ps"])) >= 1e29:
        return None, "no timed path"
    return values, ""


def border_names(path):
    """First word of every line of a border file that is not a comment."""
    names = []
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            names.append(words[0])
    return names


def read_boundaries(folder, expected):
    path = folder / "boundaries.txt"
    if not path.is_file():
        return None, "boundary report missing"
    rows = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 4 or not words[1].isdigit() or not words[2].isdigit():
            return None, f"unparsed boundary line {line!r}"
        rows.append((words[0], int(words[1]), int(words[2]), float(words[3])))
    if not rows:
        return None, "boundary report empty"
    if expected is not None and [row[0] for row in rows] != expected:
        return None, "boundary report does not follow the border file"
    return rows, ""


def table(header, rows):
    widths = [max(len(str(row[column])) for row in rows + [header]) for column in range(len(header))]
    lines = ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--tops", nargs="*", default=[], help="hierarchical runs, by folder name")
    parser.add_argument("--whole-path", action="append", default=[], metavar="RUN=FOLDER",
                        help="hierarchical run that passes on the whole-path timing in FOLDER, not its estimate")
    parser.add_argument("--borders", action="append", default=[], metavar="RUN=FILE",
                        help="border file whose every line the boundary report of RUN must give")
    args = parser.parse_args()

    expected = {}
    for item in args.borders:
        run, separator, path = item.partition("=")
        if not separator or run not in args.tops:
            parser.error(f"--borders {item}: no hierarchical run {run}")
        expected[run] = border_names(pathlib.Path(path))

    whole_path = {}
    for item in args.whole_path:
        run, separator, folder = item.partition("=")
        if not separator or run not in args.tops:
            parser.error(f"--whole-path {item}: no hierarchical run {run}")
        whole_path[run] = pathlib.Path(folder)

    failures = 0

    # Units
    rows = []
    for unit in args.units:
        values, reason = read_run(args.folder / unit, unit, FIELDS)
        if values is None:
            rows.append([unit] + ["-"] * 9 + [f"FAIL {reason}"])
            failures += 1
            continue
        slack = float(values["slack_ps"])
        memories = ", ".join(f"{name} ({bits} b)" for name, bits in values["memories"]) or "none"
        verdict = "met" if slack >= 0 else "FAIL negative slack"
        failures += slack < 0
        rows.append([unit, values["slack_ps"], values["sta_ps"], values["tns_ps"], values["cells"],
                     values["flops"], values["area_um2"], f"{values['seconds']:.0f}",
                     f"{values['memory_mb']:.0f}", memories, verdict])
    header = ["unit", "slack (ps)", "ideal WNS (ps)", "ideal TNS (ps)", "cells", "flip-flops",
              "area (um2)", "time (s)", "memory (MB)", "memories", "result"]
    text = table(header, rows)

    # Hierarchical runs
    if args.tops:
        rows = []
        for top in args.tops:
            folder = args.folder / top
            name = (folder / "summary.txt").read_text().split()[1] if (folder / "summary.txt").is_file() else "-"
            values, reason = read_run(folder, name, TOP_FIELDS)
            if values is None:
                rows.append([top, name] + ["-"] * 8 + [f"FAIL {reason}"])
                failures += 1
                continue
            slack = float(values["slack_ps"])
            if top in whole_path:
                status = whole_path[top] / "status.txt"
                timing = status.read_text().strip() if status.is_file() else "did not run"
                if timing == "pass":
                    verdict = "met by whole-path timing, estimate not the rule"
                else:
                    verdict = f"FAIL whole-path timing {timing}"
            elif slack < 0:
                verdict = "FAIL negative slack"
            elif values["borders"] != "timed":
                verdict = "met inside units, borders by ideal clocks below"
            else:
                verdict = "met"
            failures += verdict.startswith("FAIL")
            rows.append([top, name, values["slack_ps"], values["borders"], values["sta_ps"], values["cells"],
                         values["flops"], values["area_um2"], f"{values['seconds']:.0f}",
                         f"{values['memory_mb']:.0f}", verdict])
        header = ["run", "top", "estimate (ps)", "borders", "ideal WNS (ps)", "cells", "flip-flops",
                  "area (um2)", "time (s)", "memory (MB)", "result"]
        text += "\n" + table(header, rows)

        # Borders by ideal clocks
        for top in args.tops:
            folder = args.folder / top
            if not (folder / "summary.txt").is_file() or not any(
                    line.startswith("borders   untimed") for line in (folder / "summary.txt").read_text().splitlines()):
                continue
            boundaries, reason = read_boundaries(folder, expected.get(top))
            if boundaries is None:
                text += f"\n{top}: FAIL {reason}\n"
                failures += 1
                continue
            rows = []
            for name, nets, timed, worst in boundaries:
                if timed == 0:
                    verdict = "FAIL no timed net"
                    failures += 1
                else:
                    verdict = "met" if worst >= 0 else "negative by ideal clocks"
                rows.append([name, nets, timed, f"{worst:.1f}" if timed else "-", verdict])
            text += f"\n{top}: paths that cross each border, ideal clocks\n"
            text += table(["border", "nets", "timed", "worst slack (ps)", "result"], rows)

    (args.folder / "summary.txt").write_text(text)
    print(text, end="")
    print(f"synth: {failures} failed" if failures else "synth: all passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
