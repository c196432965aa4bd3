#!/usr/bin/env python3
# =============================================================================
# report.py : merged coverage figures and cover-point hits
# =============================================================================

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TARGET = 90.0
COVER_SCOPE = "tb_top.u_cover"
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
KINDS = ARMS | {"line", "function", "file"}


class Unparsed(Exception):
    pass


# =============================================================================
# Inputs
# =============================================================================

def rtl_files(file_list):
    files = []
    for line in file_list.read_text().splitlines():
        text = line.split("#", 1)[0].split("//", 1)[0].strip()
        if text and not text.startswith(("+", "-")):
            files.append(text)
    if not files:
        raise Unparsed(f"{file_list}: no source files")
    return files


def normalized(text):
    return " ".join(text.split())


def read_exclusions(path):
    """Exclusions as (file, kind, code text, reason); kind is 'line' for a
    whole line or the name of one branch of it."""
    entries = []
    if not path.is_file():
        return entries
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 4 or not all(fields):
            raise Unparsed(f"{path}:{number}: expected 'file | kind | code | reason'")
        file, kind, code, reason = fields
        if (kind == "file") != (code == "-"):
            raise Unparsed(f"{path}:{number}: code is '-' for a file and only for a file")
        if kind not in KINDS:
            raise Unparsed(f"{path}:{number}: unknown kind {kind}")
        entries.append((file, kind, normalized(code), reason, number))
    return entries


def read_cover_points(path):
    """Cover points of the top-level testbench with the test meant to hit each."""
    points = collections.OrderedDict()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split()
        if len(words) != 2:
            raise Unparsed(f"{path}:{number}: expected 'point test'")
        points[words[0]] = words[1]
    if not points:
        raise Unparsed(f"{path}: no cover points")
    return points


def read_data(path):
    """Points of one Verilator coverage file as (fields, count)."""
    points = []
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Unparsed(f"{path}: not a coverage data file")
    for line in lines[1:]:
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise Unparsed(f"{path}: unparsed line {line[:80]!r}")
        fields = dict(re.findall(r"\x01([A-Za-z]+)\x02([^\x01]*)", match.group(1)))
        points.append((fields, int(match.group(2))))
    return points


def read_info(path):
    """Line counts per source file from the merged lcov report. Its branch
    records count every instance apart, so branches are taken from the
    merged data instead."""
    files = {}
    current = None
    for line in path.read_text().splitlines():
        tag, _, value = line.partition(":")
        if tag == "SF":
            current = files.setdefault(value, {"lines": {}, "branches": []})
        elif tag == "DA" and current is not None:
            number, count = value.split(",")[:2]
            current["lines"][int(number)] = int(count)
        elif tag == "end_of_record":
            current = None
        elif line.strip() and tag not in ("TN", "BRDA", "BRF", "BRH", "FN", "FNDA", "FNF", "FNH", "LF", "LH"):
            raise Unparsed(f"{path}: unparsed line {line[:80]!r}")
    return files


def add_branches(files, points):
    """Every arm of every if, case and ?: by source position, hit when any
    instance in any run took it."""
    arms = collections.Counter()
    for fields, count in points:
        if fields.get("t") in ("line", "branch") and fields.get("o") in ARMS:
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            arms[key] += count
    for (file, line, _, kind), count in sorted(arms.items()):
        files.setdefault(file, {"lines": {}, "branches": []})["branches"].append((line, kind, count))


# =============================================================================
# Figures
# =============================================================================

def apply_exclusions(files, entries, problems):
    """Drop excluded lines and branches; return the dropped entries per file."""
    dropped = collections.defaultdict(list)
    for file, kind, code, reason, number in entries:
        source = ROOT / file
        if not source.is_file():
            problems.append(f"exclusion line {number}: {file} not found")
            continue
        hits = [index + 1 for index, text in enumerate(source.read_text().splitlines())
                if normalized(text) == code]
        if kind != "file" and len(hits) != 1:
            problems.append(f"exclusion line {number}: code text found {len(hits)} times in {file}")
            continue
        if kind == "file":
            if files.get(file, {}).get("lines"):
                problems.append(f"exclusion line {number}: {file} has coverage points")
            else:
                dropped[file].append((0, kind, reason))
            continue
        line = hits[0]
        data = files.get(file)
        if data is None:
            problems.append(f"exclusion line {number}: {file} has no coverage data")
            continue
        if kind in ("line", "function"):
            span = {line}
            if kind == "function":
                text = source.read_text().splitlines()
                last = next((index + 1 for index in range(line, len(text))
                             if text[index].strip().startswith("endfunction")), None)
                if last is None:
                    problems.append(f"exclusion line {number}: no endfunction after {file}:{line}")
                    continue
                span = set(range(line, last + 1))
            found = any(dropped_line in data["lines"] for dropped_line in span)
            for dropped_line in span:
                data["lines"].pop(dropped_line, None)
            data["branches"] = [branch for branch in data["branches"] if branch[0] not in span]
        else:
            kept = [branch for branch in data["branches"] if not (branch[0] == line and branch[1] == kind)]
            found = len(kept) < len(data["branches"])
            data["branches"] = kept
        if not found:
            problems.append(f"exclusion line {number}: no {kind} point at {file}:{line}")
            continue
        dropped[file].append((line, kind, reason))
    return dropped


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(data):
    lines = data["lines"]
    branches = data["branches"]
    return (sum(1 for count in lines.values() if count), len(lines),
            sum(1 for branch in branches if branch[2]), len(branches))


# =============================================================================
# Main
# =============================================================================

def write_status(folder, name, verdict):
    (folder / f"{name}.status").write_text(verdict + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", type=pathlib.Path, help="folder of coverage files, one a run")
    parser.add_argument("out", type=pathlib.Path, help="folder for the merged data and report")
    parser.add_argument("--rtl", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--points", type=pathlib.Path, required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()

    status = args.out / "status"
    status.mkdir(parents=True, exist_ok=True)
    for old in status.glob("*.status"):
        old.unlink()

    runs = sorted(args.data.glob("*.dat"))
    if not runs:
        write_status(status, "coverage_report", f"FAIL no coverage data in {args.data}")
        print(f"coverage: no coverage data in {args.data}")
        return 1

    merged = args.out / "merged.dat"
    info = args.out / "merged.info"
    annotated = args.out / "annotated"
    for command in ([args.tool, "--write", str(merged)] + [str(run) for run in runs],
                    [args.tool, "--write-info", str(info), str(merged)],
                    [args.tool, "--annotate", str(annotated), "--annotate-min", "1", str(merged)]):
        result = subprocess.run(command, capture_output=True, text=True, cwd=ROOT)
        if result.returncode != 0:
            write_status(status, "coverage_report", f"FAIL {command[1]} exit {result.returncode}")
            print(result.stdout + result.stderr)
            return 1

    try:
        sources = rtl_files(args.rtl)
        exclusions = read_exclusions(args.exclusions)
        points = read_cover_points(args.points)
        files = read_info(info)
        per_run = {run.stem: read_data(run) for run in runs}
        merged_points = read_data(merged)
    except (Unparsed, OSError, ValueError) as error:
        write_status(status, "coverage_report", f"FAIL {error}")
        print(f"coverage: {error}")
        return 1

    add_branches(files, merged_points)
    problems = []
    dropped = apply_exclusions(files, exclusions, problems)

    # Lines and branches, unit by unit
    print(f"{'Unit':<22} {'Lines':>15} {'%':>6} {'Branches':>15} {'%':>6}  Excluded")
    totals = [0, 0, 0, 0]
    for source in sources:
        unit = pathlib.Path(source).stem
        data = files.get(source)
        if data is None or not data["lines"]:
            if dropped.get(source):
                write_status(status, f"coverage_{unit}", "PASS")
                print(f"{unit:<22} no line or branch points left, see the exclusions")
            else:
                write_status(status, f"coverage_{unit}", "FAIL no coverage data for this file")
                print(f"{unit:<22} no coverage data")
            continue
        hit_lines, all_lines, hit_branches, all_branches = figures(data)
        totals = [a + b for a, b in zip(totals, (hit_lines, all_lines, hit_branches, all_branches))]
        line_percent = percent(hit_lines, all_lines)
        branch_percent = percent(hit_branches, all_branches)
        print(f"{unit:<22} {hit_lines:>7}/{all_lines:<7} {line_percent:6.1f} "
              f"{hit_branches:>7}/{all_branches:<7} {branch_percent:6.1f}  {len(dropped[source])}")
        low = [name for name, value in (("lines", line_percent), ("branches", branch_percent))
               if value < TARGET]
        write_status(status, f"coverage_{unit}",
                     "PASS" if not low else f"FAIL {' and '.join(low)} below {TARGET:.0f} %: "
                     f"lines {line_percent:.1f} %, branches {branch_percent:.1f} %")

    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':<22} {totals[0]:>7}/{totals[1]:<7} {line_percent:6.1f} "
          f"{totals[2]:>7}/{totals[3]:<7} {branch_percent:6.1f}  "
          f"{sum(len(entries) for entries in dropped.values())}")
    total_ok = totals[1] > 0 and line_percent >= TARGET and branch_percent >= TARGET
    write_status(status, "coverage_total",
                 "PASS" if total_ok else f"FAIL lines {line_percent:.1f} %, branches {branch_percent:.1f} %, "
                 f"target {TARGET:.0f} %")

    # Uncovered lines and branches, for the report file
    with open(args.out / "uncovered.txt", "w") as listing:
        for source in sources:
            data = files.get(source)
            if data is None:
                continue
            text = (ROOT / source).read_text().splitlines()
            for number, count in sorted(data["lines"].items()):
                if not count:
                    listing.write(f"{source}:{number}: line  {text[number - 1].strip()}\n")
            for number, kind, count in data["branches"]:
                if not count:
                    listing.write(f"{source}:{number}: {kind:<5} {text[number - 1].strip()}\n")

    # Cover points
    scope = COVER_SCOPE + "."
    hits = collections.Counter()
    seen = set()
    for fields, count in merged_points:
        if fields.get("t") == "user" and fields.get("h", "").startswith(scope):
            name = fields["h"][len(scope):]
            seen.add(name)
            hits[name] += count
    by_run = collections.defaultdict(list)
    for run, run_points in per_run.items():
        for fields, count in run_points:
            if count and fields.get("t") == "user" and fields.get("h", "").startswith(scope):
                by_run[fields["h"][len(scope):]].append(run)

    print()
    print(f"{'Cover point':<40} {'Hits':>8}  Test")
    for name, test in points.items():
        if name not in seen:
            verdict = f"FAIL not in the coverage data, should be hit by {test}"
        elif not hits[name]:
            verdict = f"FAIL not hit, should be hit by {test}"
        else:
            verdict = "PASS"
        runs_hit = sorted(set(by_run[name]))
        shown = ", ".join(runs_hit[:3]) + (f" and {len(runs_hit) - 3} more" if len(runs_hit) > 3 else "")
        print(f"{name:<40} {hits[name]:>8}  {test if not runs_hit else shown}")
        write_status(status, f"cover_{name}", verdict)
    for name in sorted(seen - set(points)):
        problems.append(f"cover point {name} is not in {args.points}")

    for problem in problems:
        print(f"coverage: {problem}")
    write_status(status, "coverage_report", "PASS" if not problems else f"FAIL {problems[0]}")
    print(f"\nmerged {len(runs)} runs into {merged}, uncovered lines in {args.out / 'uncovered.txt'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
