#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy of rtl/ and run its test
# =============================================================================

import argparse
import heapq
import os
import pathlib
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.txt"
KNOWN_ISSUES = ROOT / "dv/known_failures.txt"
COLUMNS = ["id", "file", "line", "old", "new", "test", "kind", "operator"]
WAIVER_LIMIT = 2
DIRECTED_TESTS = ("regs", "ops")
CASES_LOCK = threading.Lock()


# =============================================================================
# Inputs
# =============================================================================

def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"mutants: unparsed table line {line!r}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_reasons(path, prefix=""):
    """Read 'name reason' lines; a name without a reason is an error."""
    reasons, problems = {}, []
    if not path.is_file():
        return reasons, problems
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 1)
        if len(words) < 2:
            problems.append(f"{path.relative_to(ROOT)}:{number}: {words[0]} has no reason")
        elif words[0].startswith(prefix):
            reasons[words[0][len(prefix):]] = words[1]
    return reasons, problems


def testbench_exists(test):
    if test.startswith("eqy_"):
        return (ROOT / f"dv/mutants/{test[4:]}.eqy").is_file()
    if test.startswith("formal_"):
        return (ROOT / f"dv/formal/{test[7:]}/{test[7:]}.sby").is_file()
    if test.startswith("unit_"):
        return (ROOT / f"dv/unit/{test[5:]}/tb.f").is_file()
    return (ROOT / "dv/tb/tb.f").is_file()


# =============================================================================
# Test runs
# =============================================================================

def make(*words, timeout=None):
    command = ["make", "--no-print-directory", "-C", str(ROOT), f"BUILD={BUILD}"] + list(words)
    return subprocess.run(command, capture_output=True, text=True, timeout=timeout)


def run_test(test, source, out, timeout):
    """Build and run one test on the sources in source; return (verdict, detail, run seconds)."""
    out.mkdir(parents=True, exist_ok=True)
    status = out / "result"
    # Mutant builds carry no coverage, which only slows them, even when the
    # test command asks for coverage of its own runs.
    # Every generated file is compiled on its own and without optimization, so
    # that a mutant build finds the unchanged objects of its baseline in the
    # compiler cache and compiles the rest quickly.
    common = [f"SRC={source}", f"OUT={out}", f"VLT_JOBS={VLT_JOBS}", "VLT_UNIT_GROUPS=0", "UNIT_OPT=-O0",
              "COVERAGE="]
    try:
        if test.startswith("eqy_"):
            return run_equivalence(test[4:], source, out, timeout)
        if test.startswith("formal_"):
            return run_proof(test[7:], source, out, timeout)
        if test.startswith("unit_"):
            make("unit-run", f"UNIT={test[5:]}", f"STATUS={status}",
                 f"UNIT_TIMEOUT={timeout}", *common, timeout=timeout + BUILD_LIMIT)
            verdicts = [read_status(status)]
            seconds = read_seconds(status)
        else:
            name = test[4:]
            status_dir = out / "status"
            shutil.rmtree(status_dir, ignore_errors=True)
            make("top-build", f"STATUS_DIR={status_dir}", *common, timeout=BUILD_LIMIT)
            # A replay case needs the generator's files, which are written
            # into the build folder when they are missing.
            cases = [name]
            if name not in DIRECTED_TESTS:
                known = case_names()
                if name == "replay":
                    cases = known
            targets = [f"top-run-{case}" for case in cases]
            make("-j", str(TOP_JOBS), *targets, f"STATUS_DIR={status_dir}", f"TOP_TIMEOUT={timeout}",
                 *common, timeout=len(cases) * timeout + BUILD_LIMIT)
            build = read_status(status_dir / "top_build")
            verdicts = [build] if build[0] != "PASS" else [read_status(status_dir / f"top_{case}")
                                                            for case in cases]
            seconds = max(read_seconds(status_dir / f"top_{case}") for case in cases)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", "make did not finish", 0

    # A kill by any one case counts; otherwise the worst outcome stands
    for verdict in verdicts:
        if verdict[0] == "FAIL":
            return verdict + (seconds,)
    for verdict in verdicts:
        if verdict[0] != "PASS":
            return verdict + (seconds,)
    return "PASS", "", seconds


def run_proof(proof, source, out, timeout):
    """A proof kills a mutant only with a counterexample; an undecided proof,
    an engine error or a time-out is no verdict."""
    make("formal-proof", f"PROOF={proof}", f"SRC={source}", f"OUT={out}",
         f"FORMAL_TIMEOUT={timeout}", timeout=timeout + BUILD_LIMIT)
    status = out / "formal" / proof
    word, detail = read_status(status)
    if word == "FAIL" and not detail.startswith("counterexample"):
        word = "UNDECIDED"
    return word, detail, read_seconds(status)


def run_equivalence(job, source, out, timeout):
    """Prove the copy in source equal to rtl/ with an eqy job. Only eqy's own
    PASS, with every partition proved, is a proof. A partition that is not
    proved, undecided or different at its cut points, and a time-out leave
    the row unproved."""
    folder = out / "eqy"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    (folder / "gold").symlink_to(ROOT / "rtl")
    (folder / "gate").symlink_to(pathlib.Path(source).resolve() / "rtl")
    start = time.monotonic()
    command = ["eqy", "-j", str(VLT_JOBS), "-d", "work", str(ROOT / f"dv/mutants/{job}.eqy")]
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", f"eqy {job} after {timeout} s", int(time.monotonic() - start)
    seconds = int(time.monotonic() - start)
    output = result.stdout + result.stderr
    (folder / "eqy.log").write_text(output)

    # eqy leaves a file named after its verdict in its work folder
    verdicts = [word for word in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR") if (folder / "work" / word).is_file()]
    proved = sum(1 for line in output.splitlines() if "Proved equivalence of partition" in line)
    unproved = sum(1 for line in output.splitlines() if "Failed to prove equivalence of partition" in line)
    if result.returncode == 0 and verdicts == ["PASS"] and proved and not unproved:
        return "PASS", f"eqy {job}: {proved} partitions proved", seconds
    return "UNPROVED", f"eqy {job}: {'/'.join(verdicts) or 'no verdict'}, exit {result.returncode}, " \
                       f"{unproved} partitions not proved", seconds


def prune(folder):
    """Delete a finished row's simulator objects, some 200 MB a row, and keep
    its logs, its verdicts and the patched copy."""
    for objects in [*folder.glob("unit/*"), folder / "top" / "obj"]:
        if not objects.is_dir():
            continue
        for path in objects.iterdir():
            if path.is_dir():
                shutil.rmtree(path, ignore_errors=True)
            elif not path.name.endswith((".log", ".status", ".seconds")):
                path.unlink()


def read_seconds(path):
    try:
        return int(pathlib.Path(str(path) + ".seconds").read_text())
    except (OSError, ValueError):
        return 0


def read_status(path):
    status = pathlib.Path(str(path) + ".status")
    if not status.is_file():
        return "NOVERDICT", "no status written"
    text = status.read_text().strip()
    word, _, detail = text.partition(" ")
    return word, detail


def case_names():
    # Slots ask at once, and the generator clears its folder first, so it
    # runs under a lock.
    tests = BUILD / "cases/tests.txt"
    with CASES_LOCK:
        if not tests.is_file():
            make("top-cases", f"STATUS_DIR={WORK / 'status'}")
    return [line.split()[0] for line in tests.read_text().splitlines()
            if line.split("#", 1)[0].strip()]


def normalized(text):
    """Line text with runs of white space folded, so that reformatting keeps a row."""
    return " ".join(text.split())


def prepare_copy(row):
    """Copy rtl/ and apply the row; return (source folder, note) or (None, reason)."""
    path = ROOT / row["file"]
    if not path.is_file():
        return None, f"{row['file']} is gone"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    old = normalized(row["old"])
    if not (1 <= number <= len(lines) and normalized(lines[number - 1]) == old):
        hits = [index + 1 for index, text in enumerate(lines) if normalized(text) == old]
        if not hits:
            return None, f"line is gone from {row['file']}"
        number = min(hits, key=lambda hit: abs(hit - int(row["line"])))
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + row["new"]

    source = WORK / row["id"] / "src"
    if source.exists():
        shutil.rmtree(source)
    source.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", source / "rtl")
    (source / "dv").symlink_to(ROOT / "dv")
    (source / row["file"]).write_text("\n".join(lines) + "\n")
    note = "" if number == int(row["line"]) else f"found at line {number}"
    return source, note


# =============================================================================
# Scheduling
# =============================================================================

def run_in_slots(slots, jobs):
    """Run (key, job) pairs in slots, the ready job of the smallest key first.
    A job returns further (key, job) pairs, which become ready when it ends."""
    ready = []
    state = {"running": 0, "order": 0}
    lock = threading.Condition()

    def push(key, job):
        heapq.heappush(ready, (key, state["order"], job))
        state["order"] += 1

    def slot():
        while True:
            with lock:
                while not ready and state["running"]:
                    lock.wait()
                if not ready:
                    return
                job = heapq.heappop(ready)[2]
                state["running"] += 1
            follow = []
            try:
                follow = job()
            except Exception as error:
                print(f"mutants: runner error {error!r}", flush=True)
            finally:
                with lock:
                    state["running"] -= 1
                    lock.notify_all()
            with lock:
                for key, next_job in follow:
                    push(key, next_job)
                lock.notify_all()

    with lock:
        for key, job in jobs:
            push(key, job)
    threads = [threading.Thread(target=slot) for _ in range(slots)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


# =============================================================================
# Main
# =============================================================================

def main():
    global VLT_JOBS, TOP_JOBS, BUILD_LIMIT, BUILD, WORK
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="rows to run, all by default")
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build",
                        help="build folder of the make targets, the copies go to its mutants/")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=0, help="seconds per test run, 0 for 10x baseline")
    args = parser.parse_args()
    BUILD = args.build.resolve()
    WORK = BUILD / "mutants"

    # One build job a slot, because Verilator's conversion runs mostly on one
    # thread and a mutant build recompiles few files. A top-level build takes
    # the cores of half the slots.
    slots = max(1, args.jobs)
    VLT_JOBS = 1
    TOP_JOBS = max(1, args.jobs // 2)
    BUILD_LIMIT = 3600

    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waivers, problems = read_reasons(WAIVERS)
    known, known_problems = read_reasons(KNOWN_ISSUES, prefix="mutant_")
    problems += known_problems
    if len(waivers) > WAIVER_LIMIT:
        problems.append(f"{len(waivers)} waivers, at most {WAIVER_LIMIT} allowed")
    WORK.mkdir(parents=True, exist_ok=True)

    baselines = {}
    results = [None] * len(rows)

    # Mutants
    def one(index):
        row = rows[index]
        test = row["test"]
        if baselines[test][0] != "PASS":
            results[index] = "error", f"{test} fails on clean sources: {baselines[test][0]}"
            return []
        source, note = prepare_copy(row)
        if source is None:
            results[index] = "error", note
            return []
        timeout = args.timeout or max(120, int(10 * baselines[test][2]))
        verdict, detail, _ = run_test(test, source, WORK / row["id"], timeout)
        prune(WORK / row["id"])
        if test.startswith("eqy_"):
            outcome = "equivalent" if verdict == "PASS" else "not proved"
        else:
            outcome = {"FAIL": "killed", "PASS": "survived", "BUILD_ERROR": "does not build"}.get(verdict, "error")
        results[index] = outcome, " ".join(part for part in (note, verdict if outcome == "error" else "", detail)
                                           if part)
        return []

    # Baselines on the clean sources. A mutant build takes about as long as
    # its baseline, so the rows of the slowest baselines start first and the
    # slots finish close together.
    def baseline(test):
        start = time.monotonic()
        verdict, detail, seconds = run_test(test, ROOT, WORK / "baseline" / test, 3600)
        total = time.monotonic() - start
        print(f"baseline {test}: {verdict} {detail} (run {seconds} s, in all {total:.0f} s)", flush=True)
        baselines[test] = verdict, detail, seconds
        return [((1, -total), lambda index=index: one(index))
                for index, row in enumerate(rows) if row["test"] == test]

    for index, row in enumerate(rows):
        if not testbench_exists(row["test"]):
            results[index] = "pending", f"no testbench for {row['test']}"

    # Simulation baselines build longer than proofs, and all run before any row.
    tests = sorted({row["test"] for row in rows if testbench_exists(row["test"])})
    run_in_slots(slots, [((0, test.startswith("formal_"), -sum(row["test"] == test for row in rows)),
                          lambda test=test: baseline(test)) for test in tests])

    # Report
    counts = {}
    failed = 0
    excused = 0  # waived or known survivors, reported as skipped
    lines = []
    for row, result in zip(rows, results):
        outcome, detail = result or ("error", "the runner gave no result")
        excuse = ""
        if outcome == "survived" and row["id"] in waivers:
            excuse = f"waived: {waivers[row['id']]}"
        elif outcome in ("survived", "pending") and row["id"] in known:
            excuse = f"known issue: {known[row['id']]}"
        if outcome not in ("killed", "equivalent") and not excuse:
            failed += 1
        elif excuse:
            excused += 1
        counts[outcome] = counts.get(outcome, 0) + 1
        line = f"{row['id']:>3}  {outcome:<15} {row['test']:<13} {row['file']}:{row['line']}  {row['operator']}"
        lines.append(line + (f"  [{detail}]" if detail else "") + (f"  ({excuse})" if excuse else ""))
    for problem in problems:
        failed += 1
        lines.append(f"FAIL {problem}")

    report = "\n".join(lines) + "\n"
    (WORK / "results.txt").write_text(report)
    print(report, end="")
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    passed = counts.get("killed", 0) + counts.get("equivalent", 0)
    print(f"mutants: {passed} passed, {failed} failed, {excused} skipped")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
