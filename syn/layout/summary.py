#!/usr/bin/env python3
# =============================================================================
# summary.py : routed results table by unit and corner
# =============================================================================

import argparse
import pathlib
import re
import subprocess
import sys

from xor_arcs import Unparsed as LibraryUnparsed
from xor_arcs import excess_by_arc

CORNERS = ["WC", "BC"]
SINGLE = ["nets_needed", "nets_unrouted", "cells", "flops", "area_um2", "xor_cells", "xor_arcs",
          "xor_arcs_timed"]
BY_CORNER = ["setup_ps", "hold_ps", "setup_tns_ps", "hold_tns_ps", "xor_hold_ps"]
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB\.$")


class Unparsed(Exception):
    pass


def read_results(path):
    single, by_corner, masters = {}, {}, {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in SINGLE:
            single[words[0]] = float(words[1])
        elif len(words) == 3 and words[0] == "xor_hold_ps" and words[1] in CORNERS and words[2] == "none":
            by_corner[(words[0], words[1])] = None
        elif len(words) == 3 and words[0] in BY_CORNER and words[1] in CORNERS:
            by_corner[(words[0], words[1])] = float(words[2])
        elif len(words) == 3 and words[0] == "xor_master":
            masters[words[1]] = int(words[2])
        elif len(words) == 2 and words[0] == "unrouted_net":
            continue
        else:
            raise Unparsed(f"unparsed line {line!r} in {path.name}")
    missing = [key for key in SINGLE if key not in single]
    missing += [f"{key} {corner}" for key in BY_CORNER for corner in CORNERS
                if (key, corner) not in by_corner]
    if sum(masters.values()) != single.get("xor_cells", -1):
        missing.append("xor_master lines for every XOR2 and XNOR2 cell")
    if missing:
        raise Unparsed(f"{path.name} lacks {', '.join(missing)}")
    return single, by_corner, masters


# Each step's log ends with the time and memory that the step took.
def read_cost(logs):
    seconds, peak, steps = 0.0, 0, 0
    for log in sorted(logs):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line.strip())
            if match:
                hours, minutes, secs, kilobytes = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(kilobytes))
                steps += 1
    return seconds, peak, steps


def count_violations(path):
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type:"))


def read_unit(folder, unit, check_equivalence):
    status = folder / unit / "status.txt"
    if not status.is_file():
        raise Unparsed("did not run")
    if status.read_text().strip() != "pass":
        raise Unparsed(status.read_text().strip())

    base = pathlib.Path("asap7") / unit / "base"
    results = folder / unit / "reports" / base / "eru_layout.txt"
    drc = folder / unit / "reports" / base / "5_route_drc.rpt"
    for path in (results, drc):
        if not path.is_file():
            raise Unparsed(f"no {path.name}")
    single, by_corner, masters = read_results(results)

    seconds, peak, steps = read_cost((folder / unit / "logs" / base).glob("*.log"))
    synth_seconds, synth_peak, synth_steps = read_cost([folder / unit / "synth" / "time.txt"])
    if steps == 0 or synth_steps != 1:
        raise Unparsed("no run time in the logs")
    equivalence, proof_minutes = None, None
    if check_equivalence:
        verdict = folder / unit / "eq" / "status.txt"
        equivalence = verdict.read_text().strip() if verdict.is_file() else "fail: not run"
        timing = folder / unit / "eq" / "time.txt"
        if timing.is_file():
            proof_seconds, _, proof_steps = read_cost([timing])
            if proof_steps == 1:
                proof_minutes = proof_seconds / 60
    return {
        "single": single,
        "by_corner": by_corner,
        "masters": masters,
        "equivalence": equivalence,
        "proof_minutes": proof_minutes,
        "violations": count_violations(drc),
        "minutes": (seconds + synth_seconds) / 60,
        "peak_gb": max(peak, synth_peak) / 2**20,
    }


BUDGET_TITLE = "Top figures of the unit ports against their layout budgets"

# The test enable is a static test-mode input, held for a whole test and
# constant in operation, so the top gives it no figure and its budget is
# not checked.
UNCHECKED_PORTS = {"i_test_en"}

# The constraint file is sourced in an interpreter whose design commands
# find nothing, so that only its budget tables are kept. It stops where it
# looks for the unit, after the budgets are set.
BUDGET_READER = r"""
set reader [interp create]
$reader eval {proc unknown args {return {}}}
catch {$reader eval [list source [lindex $argv 0]]}
if {![$reader eval {array exists port_kind}] || ![$reader eval {array exists port_budget}]} {
  puts stderr "no budget tables"
  exit 1
}
foreach unit [lsort [$reader eval {array names port_kind}]] {
  foreach {name kind} [$reader eval [list set port_kind($unit)]] {
    puts "$unit $name $kind [$reader eval [list set port_budget($unit.$name)]]"
  }
}
"""


def layout_budgets(sdc):
    """Kind and budget of every unit port, as the layout constraints give them."""
    try:
        done = subprocess.run(["tclsh", "/dev/stdin", str(sdc)], input=BUDGET_READER, capture_output=True,
                              text=True, timeout=60)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise Unparsed(f"{sdc}: budgets not read ({error})")
    if done.returncode != 0:
        raise Unparsed(f"{sdc}: budgets not read ({done.stderr.strip()[:120]})")
    budgets = {}
    for line in done.stdout.splitlines():
        words = line.split()
        if len(words) != 4:
            raise Unparsed(f"{sdc}: budget line unparsed: {line}")
        budgets[(words[0], words[1])] = (words[2], float(words[3]))
    if not budgets:
        raise Unparsed(f"{sdc}: no budgets")
    return budgets


def budgets_below_top(path, units, budgets):
    """Ports of the units laid out whose figure in the whole-path timing of the
    top exceeds the budget that the layout constraints give them. A missing
    table, row or figure fails."""
    lines = pathlib.Path(path).read_text().splitlines()
    if BUDGET_TITLE not in lines:
        raise Unparsed(f"{path}: no port budget table")
    start = lines.index(BUDGET_TITLE) + 2
    laid_out = {unit.split("_backward")[0].split("_reduced")[0] for unit in units}
    below, checked, listed = [], [], set()
    for line in lines[start:]:
        if not line.strip():
            break
        cells = re.split(r"\s{2,}", line.strip())
        if len(cells) != 7:
            raise Unparsed(f"{path}: port budget row unparsed: {line}")
        unit, port, _kind, _slack, figure, _budget, result = cells
        listed.add((unit, port))
        if unit not in laid_out or port in UNCHECKED_PORTS:
            continue
        if (unit, port) not in budgets:
            below.append(f"{unit} {port}: no layout budget")
        elif result == "untimed":
            continue
        elif figure == "-":
            below.append(f"{unit} {port}: no figure at the top ({result})")
        else:
            kind, budget = budgets[(unit, port)]
            checked.append((unit, port, kind, budget, float(figure)))
            # An equalizer port keeps the specification's delay, and what its
            # figure adds is the driving cell's delay into the unit's own load.
            if float(figure) > budget and kind != "host":
                below.append(f"{unit} {port}: top {float(figure):.1f} ps against a budget of {budget:.0f} ps")
    for unit, port in sorted(budgets):
        if unit in laid_out and port not in UNCHECKED_PORTS and (unit, port) not in listed:
            below.append(f"{unit} {port}: not in the top's table")
    return below, checked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--equivalence", action="store_true", help="the routed netlist must be proved too")
    parser.add_argument("--fast-library", help="fast-corner Liberty file of the XOR2 and XNOR2 cells")
    parser.add_argument("--top-budgets", help="whole-path timing summary of the top, whose port figures "
                        "the layout budgets must cover")
    parser.add_argument("--sdc", type=pathlib.Path, default=pathlib.Path(__file__).with_name("eru.sdc"),
                        help="layout constraints that hold the budgets")
    parser.add_argument("--budget-table", type=pathlib.Path,
                        help="file for each checked port's kind, budget and top figure")
    args = parser.parse_args()

    # Hold through an XOR2 or XNOR2 at the fast corner must cover the most by
    # which a kept arc of the master can be slower than the arc that the
    # timer drops.
    excess = {}
    if args.fast_library:
        try:
            excess = excess_by_arc(args.fast_library)
        except (LibraryUnparsed, OSError, ValueError) as error:
            print(f"pnr: fast library unread: {error}")
            return 1

    header = ["unit", "corner", "setup (ps)", "hold (ps)", "XOR hold (ps)", "nets routed", "DRC", "cells",
              "flip-flops", "area (um2)", "run time (min)", "peak memory (GB)"]
    if args.equivalence:
        header += ["equivalence", "proof (min)"]
    header.append("result")
    rows = []
    notes = []
    failures = 0
    for unit in args.units:
        try:
            values = read_unit(args.folder, unit, args.equivalence)
        except (Unparsed, OSError, ValueError) as error:
            rows.append([unit, "-"] + ["-"] * (len(header) - 3) + [f"FAIL {error}"])
            failures += 1
            continue

        single = values["single"]
        needed, unrouted = int(single["nets_needed"]), int(single["nets_unrouted"])
        margin, unread = 0.0, []
        for master in values["masters"]:
            for pin in ("A", "B"):
                figure = excess.get((master, pin), "not in the fast library" if args.fast_library else None)
                if isinstance(figure, str):
                    unread.append(f"{master} {pin}: {figure}")
                elif figure is not None:
                    margin = max(margin, figure)
        if values["masters"]:
            notes.append(f"{unit}: {int(single['xor_cells']):,} XOR2 and XNOR2 cells "
                         f"({', '.join(f'{name} {count}' for name, count in sorted(values['masters'].items()))}), "
                         f"{int(single['xor_arcs_timed'])} of {int(single['xor_arcs'])} arcs timed at both corners, "
                         f"hold margin {margin:.1f} ps")

        for corner in CORNERS:
            setup = values["by_corner"][("setup_ps", corner)]
            hold = values["by_corner"][("hold_ps", corner)]
            xor_hold = values["by_corner"][("xor_hold_ps", corner)]
            faults = []
            if unrouted:
                faults.append(f"{unrouted} nets unrouted")
            if values["violations"]:
                faults.append(f"{values['violations']} DRC")
            if setup < 0:
                faults.append("setup")
            if hold < 0:
                faults.append("hold")
            if single["xor_arcs_timed"] != single["xor_arcs"]:
                faults.append("XOR arcs untimed")
            if unread:
                faults.append(f"XOR arcs unread ({unread[0]})")
            if xor_hold is not None and xor_hold < margin:
                faults.append(f"XOR hold under {margin:.1f}")
            if args.equivalence and values["equivalence"] != "pass":
                faults.append(f"equivalence {values['equivalence']}")
            failures += bool(faults)
            row = [unit, corner, f"{setup:.1f}", f"{hold:.1f}", "-" if xor_hold is None else f"{xor_hold:.1f}",
                   f"{needed - unrouted}/{needed}", str(values["violations"]), f"{int(single['cells']):,}",
                   f"{int(single['flops']):,}", f"{single['area_um2']:,.0f}",
                   f"{values['minutes']:.1f}", f"{values['peak_gb']:.1f}"]
            if args.equivalence:
                row.append("pass" if values["equivalence"] == "pass" else "fail")
                row.append("-" if values["proof_minutes"] is None else f"{values['proof_minutes']:.1f}")
            row.append("FAIL " + ", ".join(faults) if faults else "met")
            rows.append(row)

    # A port whose figure at the top exceeds its layout budget was laid out
    # against too little.
    below = []
    if args.top_budgets:
        try:
            below, checked = budgets_below_top(args.top_budgets, args.units, layout_budgets(args.sdc))
            if args.budget_table:
                args.budget_table.write_text("".join(f"{unit:14} {port:20} {kind:14} {budget:8.0f} {figure:8.1f}\n"
                                                     for unit, port, kind, budget, figure in checked))
        except (Unparsed, OSError, ValueError) as error:
            below = [f"top figures unread: {error}"]
        notes.extend(f"FAIL port budget below the top, {item}" for item in below)

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    text = "\n".join(lines + [""] + notes) + "\n"
    (args.folder / "summary.txt").write_text(text)
    print(text, end="")
    print(f"pnr: {len(rows) - failures} passed, {failures + len(below)} failed")
    return 1 if failures or below else 0


if __name__ == "__main__":
    sys.exit(main())
