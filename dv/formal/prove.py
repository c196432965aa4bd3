#!/usr/bin/env python3
# =============================================================================
# prove.py : run one SymbiYosys proof and judge it
# =============================================================================

import argparse
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]


class JobError(Exception):
    pass


# =============================================================================
# Job file
# =============================================================================

def file_list(entry, source):
    """Paths from the repository root named by one .f list. A list that is
    missing or empty, an option line or a missing file stops the job."""
    path = source / entry
    if not path.is_file():
        raise JobError(f"no file list {entry}")
    names = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = re.split(r"#|//", line, maxsplit=1)[0].strip()
        if not text:
            continue
        if len(text.split()) != 1 or text[0] in "-+" or text.startswith("/"):
            raise JobError(f"{entry}:{number}: not one path from the repository root: {text!r}")
        if not (source / text).is_file():
            raise JobError(f"{entry}:{number}: no file {text}")
        names.append(text)
    if not names:
        raise JobError(f"file list {entry} is empty")
    return names


def rewrite_files(text, source):
    """Point every [files] entry, written relative to the repository root, into
    source. A .f list is copied with its files under their paths from the
    root, so that read_slang -f reads the list itself."""
    lines = []
    section = None
    for line in text.splitlines():
        stripped = line.strip()
        match = re.fullmatch(r"\[([^\]]+)\]", stripped)
        if match:
            section = match.group(1).split()[0]
        elif section == "files" and stripped and not stripped.startswith("#"):
            words = stripped.split()
            if len(words) != 1 or words[0].startswith("/"):
                raise JobError(f"[files] entry must be one path from the repository root: {stripped!r}")
            if words[0].endswith(".f"):
                for name in [words[0]] + file_list(words[0], source):
                    lines.append(f"{name} {source / name}")
                continue
            line = str(source / words[0])
        lines.append(line)
    return "\n".join(lines) + "\n"


def task_names(job):
    result = subprocess.run(["sby", "--dumptasks", str(job)], capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"sby --dumptasks failed: {result.stderr.strip()}")
    return [word for word in result.stdout.split() if word]


# =============================================================================
# Verdict of one sby run
# =============================================================================

def judge(rc, workdir, log):
    """Return the verdict of one run: PASS, or FAIL with a reason."""
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.is_file() else ""
    text = log.read_text(errors="replace") if log.is_file() else ""
    if rc == 0 and status == "PASS":
        return "PASS"
    if status == "FAIL":
        failed = sorted(set(re.findall(r"failed assertion (\S+)", text)))
        if failed:
            names = " ".join(name.split(".")[-1] for name in failed)
            return f"FAIL counterexample {names}"
        unreached = sorted(set(re.findall(r"unreached cover statement (\S+)", text)))
        if unreached:
            return "FAIL cover not reached " + " ".join(name.split(".")[-1] for name in unreached)
        return "FAIL sby status FAIL without a trace"
    errors = [line.split("ERROR:", 1)[1].strip() for line in text.splitlines() if "ERROR:" in line]
    if status:
        return f"FAIL sby status {status}, exit {rc}" + (f": {errors[0][:120]}" if errors else "")
    return f"FAIL no status, exit {rc}" + (f": {errors[0][:120]}" if errors else "")


# =============================================================================
# Main
# =============================================================================

def descendants(pid):
    """Every process below pid, read from /proc."""
    children = {}
    for entry in pathlib.Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(entry.name))
    found, queue = [], [pid]
    while queue:
        for child in children.get(queue.pop(), []):
            found.append(child)
            queue.append(child)
    return found


def run_bounded(command, log, cwd, timeout):
    """Run sby in a process group of its own. sby starts each engine in a
    group of its own, so a time-out ends every process below sby as well."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            below = descendants(process.pid)
            os.killpg(process.pid, signal.SIGKILL)
            for pid in below:
                try:
                    os.kill(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            process.wait()
            return None


def run(args):
    source = pathlib.Path(args.src).resolve()
    out = pathlib.Path(args.out).resolve()
    proof = args.proof
    job = (pathlib.Path(args.job).resolve() if args.job
           else source / "dv/formal" / proof / f"{proof}.sby")
    status_path = out / f"{proof}.status"
    seconds_path = out / f"{proof}.seconds"
    workdir = out / proof
    out.mkdir(parents=True, exist_ok=True)
    for path in (status_path, seconds_path):
        path.unlink(missing_ok=True)
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)

    start = time.monotonic()
    verdicts = []
    if not job.is_file():
        verdicts.append(("", f"FAIL no job file {args.job or f'dv/formal/{proof}/{proof}.sby'}"))
    else:
        local = workdir / f"{proof}.sby"
        try:
            local.write_text(rewrite_files(job.read_text(), source))
        except JobError as error:
            verdicts.append(("", f"FAIL job not written: {error}"))
    if not verdicts:
        tasks = task_names(local) or [""]
        for task in tasks:
            remaining = args.timeout - (time.monotonic() - start)
            name = task or "run"
            log = workdir / f"{name}.log"
            rc = None
            if remaining > 0:
                command = ["sby", "-f", "-d", str(workdir / name), str(local)] + ([task] if task else [])
                rc = run_bounded(command, log, workdir, remaining)
            verdict = (judge(rc, workdir / name, log) if rc is not None
                       else f"FAIL time-out after {args.timeout} s")
            verdicts.append((task, verdict))
            # A counterexample decides the proof, so later tasks are not run.
            if verdict != "PASS":
                break

    seconds = time.monotonic() - start
    seconds_path.write_text(f"{seconds:.0f}\n")

    # A counterexample in any task decides the proof, then any other failure
    failures = [(task, verdict) for task, verdict in verdicts if verdict != "PASS"]
    failures.sort(key=lambda item: not item[1].startswith("FAIL counterexample"))
    if failures:
        task, verdict = failures[0]
        word, _, detail = verdict.partition(" ")
        verdict = f"{word} {detail}" + (f" (task {task})" if task else "")
    else:
        verdict = "PASS"
    status_path.write_text(verdict + "\n")
    print(f"formal_{proof}: {verdict} ({seconds:.0f} s)", flush=True)
    return 0 if verdict == "PASS" else 1


def summary(args):
    out = pathlib.Path(args.out)
    passed = failed = 0
    if not args.proofs:
        print(f"{args.label}: FAIL no proof found")
        return 1
    for proof in args.proofs:
        path = out / f"{proof}.status"
        verdict = path.read_text().strip() if path.is_file() else "FAIL no status written"
        if not verdict:
            verdict = "FAIL empty status"
        seconds = out / f"{proof}.seconds"
        spent = f" ({seconds.read_text().strip()} s)" if seconds.is_file() else ""
        print(f"formal_{proof}: {verdict}{spent}")
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
    print(f"{args.label}: {passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    one = commands.add_parser("run", help="run one proof")
    one.add_argument("proof")
    one.add_argument("--src", default=str(ROOT), help="root holding rtl/ and dv/")
    one.add_argument("--out", required=True, help="folder for work folders and verdicts")
    one.add_argument("--timeout", type=float, default=600, help="seconds for all tasks of the proof")
    one.add_argument("--job", help="job file written elsewhere, its [files] still from the root")
    every = commands.add_parser("summary", help="verdict lines of several proofs")
    every.add_argument("out")
    every.add_argument("proofs", nargs="*")
    every.add_argument("--label", default="formal", help="name on the closing line")
    args = parser.parse_args()
    return run(args) if args.command == "run" else summary(args)


if __name__ == "__main__":
    sys.exit(main())
