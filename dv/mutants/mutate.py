#!/usr/bin/env python3
# =============================================================================
# mutate.py : draw, apply and run one-line RTL mutants
# =============================================================================
"""Planted-bug (mutant) flow.

draw: picks lines of rtl/ once with shuf (fixed random source), half of them in
control logic, and picks each line's fault from a fixed operator list. Rows are
appended to mutants.tsv, never redrawn.
run:  applies each enabled row to a copy of the tree and runs the row's test.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
TABLE = os.path.join(HERE, "mutants.tsv")
ENABLED = os.path.join(HERE, "enabled.txt")
WAIVERS = os.path.join(HERE, "waivers.tsv")
HEADER = "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " >= "),
    (r" > ", " <= "),
    (r" >= ", " < "),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
    (r"'0", "'1"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|count|stall|grant|idle|done|pend|full|empty|kill|"
    r"abort|reset|scrub|enable|_en\b|pointer|index|head|tail|flag|issue|loop|"
    r"owner|slot_|phase|credit|outstanding|last|error|retire|reserve", re.I)

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|"
                  r"input|output|assert|assume|cover|property|endproperty)|"
                  r"\$error|\$fatal|\$display|assert|disable iff|rst_ni")


def unit_of(path):
    name = os.path.basename(path)[len("lzp_"):-len(".sv")]
    if name.startswith("ram_"):
        return "rf"
    return name.split("_")[0]


def candidates():
    rows = []
    rtl = os.path.join(ROOT, "rtl")
    for name in sorted(os.listdir(rtl)):
        if not name.endswith(".sv") or name == "lzp_pkg.sv":
            continue
        path = os.path.join("rtl", name)
        in_model = False
        in_checks = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if re.search(r"`ifndef\s+SYNTHESIS", text):
                    in_model = True
                if re.search(r"`(else|endif)", text):
                    in_model = False
                if re.search(r"//\s*(assertions|checks)\b", text, re.I):
                    in_checks = True
                if in_model or in_checks or SKIP.search(text):
                    continue
                code = text.split("//")[0]
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        klass = "control" if CONTROL_WORDS.search(code) else "data"
                        rows.append((path, number, text.rstrip("\n"), pattern, replacement, klass))
                        break
    return rows


def shuf(lines, count, seed):
    source = os.path.join(HERE, "random_source")
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    os.remove(source)
    return [line for line in result.stdout.splitlines() if line]


def test_of(unit):
    if os.path.exists(os.path.join(ROOT, "dv", "unit", unit, "unit.mk")):
        return "test-" + unit
    return "test-top"


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = handle.read().splitlines()[1:]
    return [line.split("\t") for line in lines if line]


def draw(args):
    table = read_table()
    taken = {(row[3], row[4]) for row in table}
    pool = [row for row in candidates() if (row[0], str(row[1])) not in taken]
    rows = list(table)
    for klass in ("control", "data"):
        keys = ["%s:%d" % (row[0], row[1]) for row in pool if row[5] == klass]
        for key in shuf(keys, args.count // 2, args.seed + klass):
            path, number = key.rsplit(":", 1)
            row = next(r for r in pool if r[0] == path and r[1] == int(number))
            new = re.sub(row[3], row[4], row[2].split("//")[0], count=1).rstrip()
            ident = "M%02d" % (len(rows) + 1)
            unit = unit_of(path)
            rows.append([ident, unit, klass, path, number, row[2], new, test_of(unit)])
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(str(field) for field in row) + "\n")
    print("draw: %d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


def run_one(row, timeout):
    ident, unit, _, path, number, old, new, test = row
    work = os.path.join(ROOT, "build", "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    for item in sorted(os.listdir(ROOT)):
        if item in ("build", ".git"):
            continue
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(work, item), ignore=shutil.ignore_patterns("build"))
        elif os.path.exists(source):
            shutil.copy(source, os.path.join(work, item))
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].rstrip() != old.rstrip():
        return ident, "line-gone"
    lines[index] = new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    build = subprocess.run(["make", "-s", "lint-verilator"], cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return ident, "no-build"
    try:
        result = subprocess.run(["make", "-s", test], cwd=work, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return ident, "timeout"
    if result.returncode == 0:
        return ident, "survived"
    if re.search(r"%Error|error:|No rule to make target", result.stdout + result.stderr) and \
            not re.search(r"\d+ passed, [1-9]\d* failed|watchdog|Assertion failed|mismatch",
                          result.stdout + result.stderr, re.I):
        return ident, "no-build"
    shutil.rmtree(work, ignore_errors=True)
    return ident, "killed"


def run(args):
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}
    waived = set()
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            waived = {line.split("\t")[0] for line in handle.read().splitlines()[1:] if line}
    table = read_table()
    if not table:
        print("mutants: table is empty")
        return 1
    rows = [row for row in table if row[1] in enabled and (not args.only or row[0] in args.only)]
    skipped = len([row for row in table if row[1] not in enabled])
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args.timeout), rows))
    killed = 0
    failed = 0
    for ident, outcome in outcomes:
        note = ""
        if outcome == "killed":
            killed += 1
        elif outcome == "survived" and ident in waived:
            note = " (waived)"
        else:
            failed += 1
        print("mutant %s: %s%s" % (ident, outcome, note))
    print("mutants: %d rows, %d run, %d in units not yet enabled" % (len(table), len(rows), skipped))
    print("mutants: %d passed, %d failed" % (killed + len(rows) - killed - failed, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    parser_draw = sub.add_parser("draw")
    parser_draw.add_argument("--count", type=int, default=30)
    parser_draw.add_argument("--seed", default="lanzhou-pka")
    parser_run = sub.add_parser("run")
    parser_run.add_argument("--jobs", type=int, default=4)
    parser_run.add_argument("--timeout", type=int, default=900)
    parser_run.add_argument("--only", nargs="*", default=[])
    args = parser.parse_args()
    return draw(args) or 0 if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
