#!/usr/bin/env python3
# =============================================================================
# check_record.py : verdict from a gatesyn run record
# =============================================================================

import argparse
import json
import re
import sys

MET = re.compile(r"the clock of \d+ ps is met with (\d+(?:\.\d+)?) ps to spare")
MISSED = re.compile(r"the clock of \d+ ps is missed by (\d+(?:\.\d+)?) ps")
BORDERS_UNKNOWN = "the slack of paths across borders of modules is not known"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("record")
    parser.add_argument("--rc", type=int, required=True, help="exit code seen")
    parser.add_argument("--check", action="append", default=[], help="check that must pass")
    parser.add_argument("--refuse", action="append", default=[], help="warning code prefix that fails")
    parser.add_argument("--slack-to", help="append the layout estimate's slack to this summary")
    parser.add_argument("--borders", action="store_true",
                        help="add to the summary whether the estimate covers paths between kept modules")
    args = parser.parse_args()

    try:
        with open(args.record) as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        print(f"FAIL {args.record}: no readable run record ({error})")
        return 1

    problems = []

    # Record must match the run
    if record.get("schema") != "run-record/0":
        problems.append(f"unknown schema {record.get('schema')!r}")
    if record.get("exit_code") != args.rc:
        problems.append(f"record exit code {record.get('exit_code')} but the run gave {args.rc}")
    if record.get("end") != "pass" or args.rc != 0:
        problems.append(f"run ended {record.get('end')!r} ({record.get('native', '')})")

    # Checks asked for
    states = {check.get("name"): check.get("state") for check in record.get("checks", [])}
    for name in args.check:
        if states.get(name) != "pass":
            problems.append(f"check {name} is {states.get(name, 'missing')}")

    # Findings
    for reason in record.get("reasons", []):
        problems.append(f"{reason.get('code')}: {reason.get('detail')}")
    counts = record.get("counts", {})
    if counts.get("errors", 1) != 0:
        problems.append(f"{counts.get('errors')} errors")
    for code, number in sorted(counts.get("warnings_by_code", {}).items()):
        if any(code.startswith(prefix) for prefix in args.refuse):
            problems.append(f"{number} warnings {code}")

    # Slack by the layout estimate
    if args.slack_to and not problems:
        native = record.get("native", "")
        met, missed = MET.search(native), MISSED.search(native)
        if met:
            slack = float(met.group(1))
        elif missed:
            slack = -float(missed.group(1))
        else:
            problems.append(f"no slack in {native!r}")
        if met or missed:
            with open(args.slack_to, "a") as summary:
                summary.write(f"slack_ps  {slack:.1f}\n")
                if args.borders:
                    borders = "untimed" if BORDERS_UNKNOWN in native else "timed"
                    summary.write(f"borders   {borders}\n")

    if problems:
        for problem in problems:
            print(f"FAIL {args.record}: {problem}")
        return 1
    print(f"PASS {args.record}: {record.get('claim', '')}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
