#!/usr/bin/env python3
# =============================================================================
# jobs.py : write the per-step job files of the spread proof
# =============================================================================

import argparse
import pathlib
import sys

# =============================================================================
# Sizes
# =============================================================================

# Steps and legal lengths of each build, as in the package, and the trellis
# lengths 2 L_p that PAM4 words have
SIZES = {
    "reduced": {"steps": 12, "lengths": (2, 3), "pam4": (2,), "define": "-DERU_REDUCED "},
    "full": {"steps": 14, "lengths": (2, 3, 4, 5), "pam4": (2, 4), "define": ""},
}
DIRECTIONS = {"forward": 1, "backward": 0}
ENGINES = {
    "pdr": "abc pdr",
    "bitwuzla": "smtbmc bitwuzla",
    "yices": "smtbmc yices",
    "boolector": "smtbmc boolector",
}

# Assertions of each solver call. The reach group has one call for every i
# below R = ceil(L / 2), each removing the others.
GROUPS = {
    "candidate": ["a_candidate", "a_pair"],
    "window": ["a_window"],
    "reach": ["a_reach"],
}
ASSERTIONS = sorted({name for names in GROUPS.values() for name in names})

FILES = [
    "rtl/eru.f",
    "dv/formal/spread/spread_clock_gate.sv",
    "dv/formal/spread/spread_harness.sv",
]

# The open clock gate is compiled into a library of its own that is searched
# first, so it takes the place of the latch gate of the file list. A latch
# left after reading means that the shipped gate was elaborated.
READ_RTL = "-v spread=spread_clock_gate.sv -L spread -f rtl/eru.f"


# =============================================================================
# Job file
# =============================================================================

def job_name(size, direction, length, step):
    return f"spread_{direction}_{size}_l{length}_step{step:02d}"


def job_text(size, direction, length, step, engine, depth, cover):
    parameters = f"-G FORWARD={DIRECTIONS[direction]} -G STEP={step} -G LENGTH={length}"
    # Each group of assertions is a solver call of its own, which the
    # solvers close far sooner than all groups in one call. At L = 2 every
    # state is one step from every state and the reach group is empty.
    reach = (length + 1) // 2
    groups = ["candidate", "window"] + [f"reach{i}" for i in range(1, reach)]
    # The cover task, where a PAM4 word has this length, shows one reaching
    # the stored metrics of the step.
    pam4 = cover and length in SIZES[size]["pam4"]
    lines = ["[tasks]"] + groups + (["pam4"] if pam4 else []) + ["", "[options]"]
    if pam4:
        lines += [f"{group}: mode prove" for group in groups] + ["pam4: mode cover"]
    else:
        lines.append("mode prove")
    lines += [
        f"depth {depth}",
        "",
        "[engines]",
        ENGINES[engine],
        "",
        "[script]",
        f"read_slang -DFORMAL {SIZES[size]['define']}{parameters} {READ_RTL} spread_harness.sv --top spread_harness",
        "select -assert-none t:$dlatch",
        "prep -flatten -top spread_harness",
        "chformal -remove c:*u_acs*",
    ]
    for group in groups:
        kind = group.rstrip("0123456789")
        others = [f"c:*{name}" for name in ASSERTIONS if name not in GROUPS[kind]]
        if kind == "reach":
            others += [f"c:*g_reach?{i}?.a_reach" for i in range(1, reach) if f"reach{i}" != group]
        lines.append(f"{group}: chformal -remove {' '.join(others)}")
    if pam4:
        lines.append("pam4: chformal -assert -remove")
    # The metric registers of the step before are free, and the harness
    # assumes that step's window on them. Registers that no live state reads
    # are gone already, and a cut that misses a live one is an error.
    if step > 0:
        registers = f"c:*g_step?{step - 1}?.g_state*.u_acs.metric_r"
        lines.append(f"select -assert-min {2 ** length} {registers}")
        lines.append(f"cutpoint {registers}")
    lines += ["opt_clean -purge", "", "[files]"] + FILES
    return "\n".join(lines) + "\n"


def selected(args):
    for size in args.sizes:
        for direction in args.directions:
            for length in SIZES[size]["lengths"]:
                if args.lengths and length not in args.lengths:
                    continue
                for step in range(SIZES[size]["steps"]):
                    if args.steps and step not in args.steps:
                        continue
                    yield size, direction, length, step


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="folder for the job files")
    parser.add_argument("--sizes", nargs="+", choices=SIZES, default=list(SIZES))
    parser.add_argument("--directions", nargs="+", choices=DIRECTIONS, default=list(DIRECTIONS))
    parser.add_argument("--lengths", nargs="*", type=int, default=[])
    parser.add_argument("--steps", nargs="*", type=int, default=[])
    parser.add_argument("--engine", choices=ENGINES, default="boolector")
    parser.add_argument("--depth", type=int, default=3)
    parser.add_argument("--name", help="write the one selected job as <out>/<name>.sby")
    parser.add_argument("--cover", action="store_true",
                        help="add a cover task of a PAM4 word to jobs of a PAM4 length")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    # Longest jobs first, so that a parallel run does not end on them
    jobs = sorted(selected(args), key=lambda job: (job[0] != "full", -job[2]))
    if not jobs or (args.name and len(jobs) != 1):
        print(f"jobs: {len(jobs)} jobs selected", file=sys.stderr)
        return 1
    names = []
    for size, direction, length, step in jobs:
        name = args.name or job_name(size, direction, length, step)
        text = job_text(size, direction, length, step, args.engine, args.depth, args.cover)
        if args.name:
            command = " ".join(sys.argv[1:])
            text = f"# Written by jobs.py {command}\n\n" + text
        (out / f"{name}.sby").write_text(text)
        names.append(name)
    print(" ".join(names))
    return 0


if __name__ == "__main__":
    sys.exit(main())
