#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL faults into mutants.tsv
# =============================================================================

import argparse
import hashlib
import pathlib
import random
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
RANDOM_SOURCE = ROOT / "build/mutants/random-source"
SEED = 20260001
COLUMNS = ["id", "file", "line", "old", "new", "test", "kind", "operator"]
HEADER = [
    "# Deliberate test bugs. Each row is applied only to a copy of rtl/ under build/mutants/,",
    "# never to the sources. Rows are drawn once by dv/mutants/draw.py and later draws only add,",
    "# except rows whose test is formal_<proof>: these are placed by hand on the property that the",
    "# proof covers, and only a counterexample of that proof kills them. The rows on the reset",
    "# register of the top, which the draw leaves out, are placed by hand as well. A row whose",
    "# test is eqy_<job> is proved equivalent to the sources by dv/mutants/<job>.eqy on its copy.",
]
# The RAM model stands for the macro, which is what the layout takes, so a
# fault in it is no fault of the design.
EXCLUDED = {"rtl/eru_pkg.sv", "rtl/eru_top.sv", "rtl/eru_clock_gate.sv", "rtl/eru_ram_model.sv"}

# Words that mark a line as control logic
CONTROL_WORDS = {
    "valid", "en", "enable", "ready", "req", "request", "serve", "grant", "pend", "busy",
    "lock", "locked", "state", "phase", "kind", "count", "age", "hold", "held", "flush",
    "squelch", "start", "done", "commit", "swap", "copy", "staging", "acquired", "release",
    "drain", "los", "stuck", "holdoff", "irq", "events", "psel", "penable", "pwrite", "pready",
    "pslverr", "access", "want", "may", "lose", "lost", "writes", "left", "seq", "timeout",
    "wait", "clear", "snapshot", "pending",
}


# =============================================================================
# Line scanning
# =============================================================================

def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index].rstrip(), text[index:])


def is_declaration(code):
    return re.match(
        r"\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar|import|"
        r"input|output|inout|module|endmodule|function|endfunction|package|\w+_t)\b", code) is not None


def candidate_lines(path):
    """Yield (number, text, in_reset) for lines that may carry a fault."""
    in_header = False
    in_assertions = False
    in_reset = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code, _ = split_comment(text)
        stripped = code.strip()
        if re.match(r"\s*module\b", code):
            in_header = True
        if in_header:
            if re.match(r"\s*\);", code):
                in_header = False
            continue
        if text.strip() == "// Assertions":
            in_assertions = True
        if re.match(r"\s*endmodule\b", code):
            in_assertions = False
        if in_assertions or not stripped:
            continue
        if re.search(r"if \(!i_rst_n\)", code):
            in_reset = True
        elif re.match(r"\s*end\b.*\belse\b", code) or re.match(r"\s*else\b", code):
            in_reset = False
        if is_declaration(code) or "\t" in text:
            continue
        if re.match(r"\s*(always_ff|always_comb|always_latch|for|case|unique|priority|default|end|begin|"
                    r"endcase|endgenerate|generate|initial|final)\b", code) and "if (" not in code:
            continue
        if re.match(r"\s*\.", code) or re.search(r"\b(assert|assume|cover|property|disable)\b|\$", code):
            continue

        # Reset branches and generate conditions are not logic to fault
        if "i_rst_n" in code or re.search(r"begin\s*:\s*g_", code):
            continue
        yield number, text, in_reset


def words_of(code):
    return {part for token in re.findall(r"[A-Za-z_]\w*", code) for part in token.lower().split("_") if part}


def is_control(code):
    return bool(words_of(code) & CONTROL_WORDS)


# =============================================================================
# Expression helpers
# =============================================================================

def expression_span(code):
    """Return (start, end) of the part of a line that holds an expression."""
    match = re.match(r"(\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s*)(<=|=)\s", code)
    if match and not re.match(r"\s*(if|end|else)\b", code):
        start = match.end()
        return start, len(code.rstrip(";")) if code.endswith(";") else len(code)
    match = re.search(r"\bif \(", code)
    if match:
        depth = 0
        for index in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                return match.end(), index
        return None
    if re.match(r"\s*(\|\||&&|\||&|\?|:|\+|-)", code):
        return 0, len(code.rstrip(";")) if code.endswith(";") else len(code)
    return None


def top_level_split(expression, operator):
    """Split at depth 0 on a binary operator, as a list of (start, end)."""
    parts, depth, start, index = [], 0, 0, 0
    while index < len(expression):
        char = expression[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and expression.startswith(f" {operator} ", index - 1) and index > 0:
            parts.append((start, index - 1))
            start = index + len(operator) + 1
            index = start
            continue
        index += 1
    parts.append((start, len(expression)))
    return parts


def outside_brackets(code, position):
    return code[:position].count("[") == code[:position].count("]")


def in_cast_width(code, position):
    """True inside the parentheses of a width cast such as (W + 1)'(x)."""
    depth = 0
    for index in range(position, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            if depth == 0:
                return code[index + 1:index + 2] == "'"
            depth -= 1
    return False


def plain_operand(code, position):
    return outside_brackets(code, position) and not in_cast_width(code, position)


def replace_first(code, span, pattern, make, plain=False):
    start, end = span
    for match in re.finditer(pattern, code[start:end]):
        position = start + match.start()
        if plain and not plain_operand(code, position):
            continue
        replacement = make(match)
        if replacement is None:
            continue
        return code[:position] + replacement + code[start + match.end():]
    return None


# =============================================================================
# Fault operators
# =============================================================================

def op_equality(code, span, in_reset):
    swapped = {" == ": " != ", " != ": " == "}
    return replace_first(code, span, r" (==|!=) ", lambda m: swapped[m.group(0)])


def op_relational(code, span, in_reset):
    swapped = {" < ": " <= ", " <= ": " < ", " > ": " >= ", " >= ": " > "}
    return replace_first(code, span, r" (<=|>=|<|>) ", lambda m: swapped[m.group(0)])


def op_invert_condition(code, span, in_reset):
    match = re.search(r"\bif \(", code)
    if match and span and span[0] == match.end():
        return code[:span[0]] + "!(" + code[span[0]:span[1]] + ")" + code[span[1]:]
    return None


def op_arithmetic(code, span, in_reset):
    swapped = {" + ": " - ", " - ": " + "}
    return replace_first(code, span, r" (\+|-) ", lambda m: swapped[m.group(0)], plain=True)


def op_swap_select(code, span, in_reset):
    start, end = span
    expression = code[start:end]
    match = re.fullmatch(r"(.+?) \? ([^?:]+) : ([^?:]+)", expression)
    if not match or "?" in match.group(1):
        return None
    swapped = f"{match.group(1)} ? {match.group(3)} : {match.group(2)}"
    return code[:start] + swapped + code[end:]


def op_constant(code, span, in_reset):
    def bump(match):
        if match.group("width"):
            width, value = int(match.group("width")), int(match.group("value"))
            if width < 2:
                return None
            return f"{width}'d{(value + 1) % (1 << width)}"
        if match.group("cast"):
            return f"{match.group('cast')}'({int(match.group('castvalue')) + 1})"
        return str(int(match.group("plain")) + 1)
    pattern = (r"(?P<width>\d+)'d(?P<value>\d+)|(?P<cast>\b[A-Z_][A-Z0-9_]*)'\((?P<castvalue>\d+)\)"
               r"|(?<![\w'])(?P<plain>\d+)(?![\w'{])")
    return replace_first(code, span, pattern, bump, plain=True)


def op_index(code, span, in_reset):
    def shift(match):
        content = match.group(1)
        if re.fullmatch(r"\d+", content):
            value = int(content)
            return f"[{value - 1 if value > 0 else value + 1}]"
        if re.search(r"-1\b", content):
            return "[" + re.sub(r"-1\b", "-2", content, count=1) + "]"
        return None
    return replace_first(code, span, r"\[([^\[\]]+)\]", shift)


def op_drop_term(code, span, in_reset):
    start, end = span
    expression = code[start:end]
    for operator in ("||", "&&", "|", "&"):
        parts = top_level_split(expression, operator)
        if len(parts) >= 2:
            kept = expression[:parts[-2][1]]
            if not re.search(r"[A-Za-z_]\w*", kept):
                return None
            return code[:start] + kept + code[end:]
    return None


def op_stuck(code, span, in_reset):
    match = re.match(r"(\s*(?:assign\s+)?)([\w.\[\]]+)(\s*(?:<=|=)\s*)(.+);$", code)
    if not match or in_reset or re.fullmatch(r"'[01]|\d+'[bdh]\w+", match.group(4)):
        return None
    field = re.split(r"[.\[]", match.group(2).strip())[-1] or match.group(2)
    if "." in match.group(2):
        field = match.group(2).split(".")[-1]
    if not words_of(field) & {"valid", "en", "enable", "ready", "serve", "swap", "copy",
                              "release", "write", "req", "done", "start", "flush", "clear"}:
        return None
    value = "1'b1" if "~" in match.group(4) or "!" in match.group(4) else "1'b0"
    return f"{match.group(1)}{match.group(2)}{match.group(3)}{value};"


def op_reset_value(code, span, in_reset):
    if not in_reset:
        return None
    flipped = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    match = re.match(r"(\s*[\w.\[\]]+\s*<=\s*)('0|'1|1'b0|1'b1);$", code)
    if match:
        return f"{match.group(1)}{flipped[match.group(2)]};"
    return None


OPERATORS = [
    ("invert_condition", op_invert_condition),
    ("equality", op_equality),
    ("relational", op_relational),
    ("arithmetic", op_arithmetic),
    ("swap_select", op_swap_select),
    ("constant", op_constant),
    ("index", op_index),
    ("drop_term", op_drop_term),
    ("stuck", op_stuck),
    ("reset_value", op_reset_value),
]


def faults_for(text, in_reset):
    code, comment = split_comment(text)
    span = expression_span(code)
    faults = []
    for name, operator in OPERATORS:
        if span is None and name != "reset_value":
            continue
        new_code = operator(code, span, in_reset)
        if new_code is not None and new_code != code:
            faults.append((name, new_code + ((" " + comment) if comment else "")))
    return faults


# =============================================================================
# Table
# =============================================================================

def read_table():
    rows = []
    if TABLE.is_file():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(rows):
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def default_test(file):
    name = pathlib.Path(file).stem
    if name.startswith("eru_bmu") or name == "eru_table":
        return "unit_bmu"
    if name in ("eru_trellis", "eru_acs4", "eru_merge"):
        return "unit_trellis"
    if name in ("eru_reconf", "eru_reconf_burst", "eru_reconf_transform", "eru_regs"):
        return "unit_reconf"
    if name in ("eru_profile", "eru_ram"):
        return "unit_profile"
    if name == "eru_level_fit":
        return "unit_level_fit"
    if name in ("eru_ingress", "eru_window", "eru_egress") and (ROOT / "dv/unit/edge/tb.f").is_file():
        return "unit_edge"
    if name.startswith("eru_train") or name == "eru_prbs31":
        return "unit_train"
    if name == "eru_track":
        return "unit_track"
    if name.startswith("eru_mon"):
        return "unit_mon"
    return "top_replay"


def changed_lines(since, rtl_files):
    """Line numbers that the work tree adds or changes against a commit, by file."""
    result = {}
    for file in rtl_files:
        diff = subprocess.run(["git", "diff", "-U0", since, "--", file], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
        numbers = set()
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
            start, count = int(match.group(1)), int(match.group(2) or 1)
            numbers.update(range(start, start + count))
        result[file] = numbers
    return result


def relocated(rows, rtl_files):
    """Rows at the line where their text now stands. Text that left its file
    for exactly one other file, as when a block moves into a sub-module, is
    followed there; a row whose text is gone leaves."""
    def places(file, old):
        lines = (ROOT / file).read_text().splitlines()
        return [index + 1 for index, text in enumerate(lines) if " ".join(text.split()) == old]

    kept = []
    for row in rows:
        old = " ".join(row["old"].split())
        hits = places(row["file"], old)
        if not hits:
            others = [file for file in rtl_files
                      if file != row["file"] and file not in EXCLUDED and places(file, old)]
            if len(others) == 1:
                print(f"draw: row {row['id']} follows its text from {row['file']} to {others[0]}")
                row["file"] = others[0]
                hits = places(row["file"], old)
        if not hits:
            print(f"draw: row {row['id']} leaves, its line is gone from {row['file']}")
            continue
        number = min(hits, key=lambda hit: abs(hit - int(row["line"])))
        if number != int(row["line"]):
            print(f"draw: row {row['id']} moves from line {row['line']} to {number}")
            row["line"] = number
        kept.append(row)
    return kept


def make_random_source():
    RANDOM_SOURCE.parent.mkdir(parents=True, exist_ok=True)
    blocks = (hashlib.sha256(f"{SEED}:{index}".encode()).digest() for index in range(32768))
    RANDOM_SOURCE.write_bytes(b"".join(blocks))


def shuffled(keys):
    result = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def builds(file, number, new_text, rtl_files):
    """Elaborate the shipped build with the fault applied to a copy."""
    with tempfile.TemporaryDirectory() as folder:
        copy = pathlib.Path(folder)
        shutil.copytree(ROOT / "rtl", copy / "rtl")
        path = copy / file
        lines = path.read_text().splitlines()
        lines[number - 1] = new_text
        path.write_text("\n".join(lines) + "\n")
        command = ["slang", "--quiet", "--top", "eru_top"] + rtl_files
        return subprocess.run(command, cwd=copy, capture_output=True).returncode == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rows", type=int, default=30)
    parser.add_argument("--list", action="store_true", help="print the candidate faults and stop")
    parser.add_argument("--files", nargs="*", default=None,
                        help="draw only from these RTL files, for a unit that joins later")
    parser.add_argument("--add", type=int, default=0,
                        help="add this many rows, half in control logic, beyond the table")
    parser.add_argument("--since", default=None,
                        help="draw only from lines added or changed since this commit")
    parser.add_argument("--relocate", action="store_true",
                        help="move rows to the line where their text now stands, drop rows whose line is gone")
    args = parser.parse_args()

    rtl_files = [line.strip() for line in (ROOT / "rtl/eru.f").read_text().splitlines()
                 if line.strip().endswith(".sv")]
    missing = [file for file in rtl_files if not (ROOT / file).is_file()]
    if missing:
        print("draw: not all units are written: " + " ".join(missing))
        return 1

    rows = read_table()
    if args.relocate:
        rows = relocated(rows, rtl_files)
        write_table(rows)
        print(f"draw: {len(rows)} rows in {TABLE.relative_to(ROOT)}")
        return 0
    used = {(row["file"], " ".join(row["old"].split())) for row in rows}
    if args.add:
        quota = {"control": args.add // 2, "data": args.add - args.add // 2}
    else:
        quota = {kind: args.rows // 2 - sum(row["kind"] == kind for row in rows)
                 for kind in ("control", "data")}
    changed = changed_lines(args.since, rtl_files) if args.since else None
    if max(quota.values()) <= 0:
        print(f"draw: table already holds {len(rows)} rows")
        return 0

    # Pools of candidate lines by kind
    pools = {"control": {}, "data": {}}
    for file in rtl_files:
        if file in EXCLUDED or (args.files is not None and file not in args.files):
            continue
        for number, text, in_reset in candidate_lines(ROOT / file):
            if changed is not None and number not in changed.get(file, set()):
                continue
            faults = faults_for(text, in_reset)
            if faults and (file, " ".join(text.split())) not in used:
                kind = "control" if is_control(split_comment(text)[0]) else "data"
                pools[kind][f"{file}:{number}"] = (file, number, text, faults)

    if args.list:
        for kind in ("control", "data"):
            for key, (file, number, text, faults) in sorted(pools[kind].items()):
                for name, new_text in faults:
                    print(f"{kind}\t{key}\t{name}\t{text.strip()}\t=>\t{new_text.strip()}")
        return 0

    make_random_source()
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for kind in ("control", "data"):
        for key in shuffled(sorted(pools[kind])):
            if quota[kind] <= 0:
                break
            file, number, text, faults = pools[kind][key]
            chooser = random.Random(f"{SEED}:{file}:{text.strip()}")
            name, new_text = faults[chooser.randrange(len(faults))]
            if not builds(file, number, new_text, rtl_files):
                print(f"draw: {key} {name} does not build, drawing on")
                continue
            rows.append({"id": next_id, "file": file, "line": number, "old": text.strip(),
                         "new": new_text.strip(), "test": default_test(file), "kind": kind,
                         "operator": name})
            next_id += 1
            quota[kind] -= 1
        if quota[kind] > 0:
            print(f"draw: only {args.rows // 2 - quota[kind]} {kind} lines could be drawn")

    write_table(rows)
    print(f"draw: {len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
