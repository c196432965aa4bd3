#!/usr/bin/env python3
# =============================================================================
# test_summary.py : test verdicts against the known-issues list
# =============================================================================

import argparse
import pathlib
import sys


def read_known_issues(path):
    known = {}
    if not path.is_file():
        return known, []
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 1)
        if len(words) < 2:
            problems.append(f"{path}:{number}: {words[0]} has no reason")
            continue
        known[words[0]] = words[1]
    return known, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("status_dir", type=pathlib.Path)
    parser.add_argument("known_issues", type=pathlib.Path)
    parser.add_argument("required", nargs="*", help="tests that must have run")
    parser.add_argument("--cases", type=pathlib.Path, help="tests.txt whose cases must have run")
    parser.add_argument("--case-prefix", action="append", dest="case_prefixes",
                        help="status name of a case is this prefix and the case, top_ by default")
    parser.add_argument("--label", default="test", help="name on the closing line")
    args = parser.parse_args()

    status_dir = args.status_dir
    known, problems = read_known_issues(args.known_issues)
    required = list(args.required)
    if args.cases and args.cases.is_file():
        for line in args.cases.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                required += [prefix + words[0] for prefix in args.case_prefixes or ["top_"]]

    verdicts = {path.name[: -len(".status")]: path.read_text().strip()
                for path in status_dir.glob("*.status")}
    for name in required:
        verdicts.setdefault(name, "FAIL did not run")

    passed = failed = expected = 0
    for name in sorted(verdicts):
        verdict = verdicts[name] or "NOVERDICT empty status"
        if verdict == "PASS":
            passed += 1
            note = "  (listed as a known issue, now passes)" if name in known else ""
            print(f"PASS   {name}{note}")
        elif name in known:
            expected += 1
            print(f"KNOWN  {name}: {verdict} [{known[name]}]")
        else:
            failed += 1
            print(f"FAIL   {name}: {verdict}")

    for problem in problems:
        failed += 1
        print(f"FAIL   {problem}")

    print(f"known issues that failed: {expected}, new failures: {failed}")
    print(f"{args.label}: {passed} passed, {failed + expected} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
