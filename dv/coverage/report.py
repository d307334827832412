#!/usr/bin/env python3
# =============================================================================
# report.py : merge, annotate and check RTL coverage
# =============================================================================

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0

# ---------------------------------------------------------------------------
# Reading
# ---------------------------------------------------------------------------

POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_lines(text):
    """Line set of Verilator's S key, such as 12-15,18."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, errors):
    """Points of one .dat file, summed over instances."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                errors.append(f"{path}:{number}: unparsed line")
                continue
            keys = {}
            for field in match.group(1).split("\x01")[1:]:
                key, _, value = field.partition("\x02")
                keys[key] = value
            try:
                file, line, kind = keys["f"], int(keys["l"]), keys["t"]
                covered = parse_lines(keys["S"]) if keys.get("S") else set()
            except (KeyError, ValueError):
                errors.append(f"{path}:{number}: point without file, line or type")
                continue
            file = os.path.relpath(file) if os.path.isabs(file) else os.path.normpath(file)
            name = (file, line, keys.get("n", ""), kind, keys.get("o", ""))
            count, lines = points.get(name, (0, set()))
            points[name] = (count + int(match.group(2)), lines | covered)
    return points


EXCLUSION = re.compile(r"^(\S+)\s+(\d+(?:-\d+)?|/.+?/(?=\s))\s+(\S.*)$")
COVER_EXCLUSION = re.compile(r"^cover\s+(\S+)\s+(\S.*)$")


def read_exclusions(path, errors, covers):
    """Line exclusions, and cover-point exclusions into covers."""
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            if text.startswith("cover "):
                match = COVER_EXCLUSION.match(text)
                if not match:
                    errors.append(f"{path}:{number}: needs a cover point and a reason")
                else:
                    covers[match.group(1)] = (match.group(2), f"{path}:{number}")
                continue
            match = EXCLUSION.match(text)
            if not match:
                errors.append(f"{path}:{number}: needs a file, N, N-M or /regex/, and a reason")
                continue
            if match.group(2).startswith("/"):
                try:
                    re.compile(match.group(2)[1:-1])
                except re.error as error:
                    errors.append(f"{path}:{number}: bad regex, {error}")
                    continue
            exclusions.append({"file": match.group(1), "where": match.group(2),
                               "reason": match.group(3), "at": f"{path}:{number}",
                               "lines": 0, "branches": 0})
    return exclusions


def excluded_lines(exclusion, file):
    if not fnmatch.fnmatch(file, exclusion["file"]):
        return set()
    where = exclusion["where"]
    if where.startswith("/"):
        pattern = re.compile(where[1:-1])
        with open(file, encoding="utf-8", errors="replace") as handle:
            return {n for n, text in enumerate(handle, 1) if pattern.search(text)}
    return parse_lines(where)


# ---------------------------------------------------------------------------
# Figures
# ---------------------------------------------------------------------------


def tally(points, exclusions=()):
    """Per RTL file: [lines, lines hit, branches, branches hit]."""
    line_hits, branches = {}, {}
    for (file, line, _, kind, _), (count, lines) in points.items():
        if not file.startswith("rtl/"):
            continue
        if kind == "branch":
            branches.setdefault(file, []).append((line, count, lines))
        elif kind == "line":
            lines = lines or {line}
        else:
            continue
        hits = line_hits.setdefault(file, {})
        for number in lines:
            hits[number] = hits.get(number, False) or count > 0

    # A branch goes with the line of its condition or with its whole body.
    def dropped(branch, skip):
        line, _, lines = branch
        return line in skip or (lines and lines <= skip)

    table = {}
    for file in sorted(set(line_hits) | set(branches)):
        skip = set()
        for exclusion in exclusions:
            lines = excluded_lines(exclusion, file)
            exclusion["lines"] += len(lines & set(line_hits.get(file, {})))
            exclusion["branches"] += sum(1 for b in branches.get(file, []) if dropped(b, lines))
            skip |= lines
        hits = {n: hit for n, hit in line_hits.get(file, {}).items() if n not in skip}
        kept = [b[1] for b in branches.get(file, []) if not dropped(b, skip)]
        table[file] = [len(hits), sum(hits.values()), len(kept), sum(1 for c in kept if c)]
    return table


DECLARED = re.compile(r"^\s*(?:(c_\w+)\s*:\s*cover\s+property|`LZP_EVENT\(\s*(\w+)\s*,)")


def declared_covers(path, errors):
    """Names of the cover points declared in the testbench wrapper."""
    names = []
    try:
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                match = DECLARED.match(text)
                if match:
                    names.append(match.group(1) or "c_" + match.group(2))
    except OSError as error:
        errors.append(f"{path}: {error.strerror}")
        return names
    if not names:
        errors.append(f"{path}: no cover points declared")
    for name in sorted({name for name in names if names.count(name) > 1}):
        errors.append(f"{path}: cover point {name} declared twice")
    return names


def cover_points(points):
    """Counts of the user cover points, by name, summed over instances."""
    counts = {}
    for (_, _, _, kind, name), (count, _) in points.items():
        if kind == "user":
            counts[name] = counts.get(name, 0) + count
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, figures):
    lines, lines_hit, branches, branches_hit = figures
    return (f"{name:34} {lines_hit:6}/{lines:<6} {percent(lines_hit, lines):6.1f}%"
            f" {branches_hit:6}/{branches:<6} {percent(branches_hit, branches):6.1f}%")


def total(table):
    return [sum(figures[i] for figures in table.values()) for i in range(4)]


# ---------------------------------------------------------------------------
# Main
# ---------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--covers", default="dv/top/lzp_tb_top.sv")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    errors = []

    # runs
    data = []
    per_test = {}
    read_total = 0
    for test in args.tests:
        rc_file = os.path.join(args.build, "logs", test + ".rc")
        try:
            with open(rc_file) as handle:
                rc = handle.read().strip()
        except OSError:
            rc = "missing"
        if rc != "0":
            errors.append(f"{test}: exit code {rc}, see {args.build}/logs/{test}.log")
        files = sorted(glob.glob(os.path.join(args.build, "data", test, "*.dat")))
        if not files:
            errors.append(f"{test}: no coverage data written")
        points = {}
        for path in files:
            for name, (count, lines) in read_points(path, errors).items():
                old_count, old_lines = points.get(name, (0, set()))
                points[name] = (old_count + count, old_lines | lines)
        per_test[test] = total(tally(points))
        read_total += sum(count for count, _ in points.values())
        data += files

    # merge and annotation
    merged = os.path.join(args.build, "merged.dat")
    annotated = os.path.join(args.build, "annotated")
    if data:
        for command in (["verilator_coverage", "--write", merged] + data,
                        ["verilator_coverage", "--annotate-all", "--annotate-min", "1",
                         "--annotate", annotated, merged]):
            result = subprocess.run(command, capture_output=True, text=True)
            if result.returncode != 0:
                errors.append(f"{command[1]} failed: {result.stderr.strip()[-300:]}")
                break
    points = read_points(merged, errors) if os.path.exists(merged) else {}
    if data and not points:
        errors.append(f"{merged}: no points")
    # The merge adds the counts of equal points, so a file it did not read
    # shows as a smaller sum.
    if len(data) < len(args.tests):
        errors.append(f"{len(data)} coverage files for {len(args.tests)} runs")
    merged_total = sum(count for count, _ in points.values())
    if points and merged_total != read_total:
        errors.append(f"{merged}: counts sum to {merged_total}, the {len(data)} files to {read_total}")

    cover_exclusions = {}
    exclusions = read_exclusions(args.exclusions, errors, cover_exclusions)
    table = tally(points, exclusions)
    with open(args.rtl) as handle:
        listed = [line.strip() for line in handle if line.strip()]
    figures = total(table)
    if not figures[0] or not figures[2]:
        errors.append("no RTL lines or no RTL branches measured")

    # figures
    heading = f"{'':34} {'lines':>14} {'':7} {'branches':>14}"
    print("coverage per test, RTL files it reaches")
    print(heading)
    for test in args.tests:
        print(row(test, per_test[test]) if any(per_test[test]) else f"{test:34} no data")
    print()
    print("coverage per RTL file, all tests merged")
    print(heading)
    for file in listed:
        if file in table:
            print(row(file, table[file]))
        else:
            print(f"{file:34} no coverage points")
    for file in sorted(set(table) - set(listed)):
        print(row(file, table[file]) + "  (not in " + args.rtl + ")")
    print(row("total", figures))
    print()

    for exclusion in exclusions:
        print(f"excluded {exclusion['file']} {exclusion['where']}: "
              f"{exclusion['lines']} lines, {exclusion['branches']} branches, {exclusion['reason']}")
        if not exclusion["lines"] and not exclusion["branches"]:
            errors.append(f"{exclusion['at']}: exclusion matches nothing")
    print(f"annotated sources in {annotated}")
    print("case items are line points in Verilator, so they count as lines, not branches")

    # cover points, every one declared in the wrapper and no other
    counts = cover_points(points)
    declared = declared_covers(args.covers, errors)
    if data:
        for name in declared:
            if name not in counts:
                errors.append(f"cover point {name} of {args.covers} has no count in the data")
        for name in sorted(set(counts) - set(declared)):
            errors.append(f"cover point {name} is not declared in {args.covers}")
    missed = []
    print()
    print("cover points, all tests merged")
    for name in sorted(counts):
        note = ""
        if name in cover_exclusions:
            note = f"  excluded: {cover_exclusions[name][0]}"
        elif not counts[name]:
            note = "  NOT REACHED"
            missed.append(name)
        print(f"{name:40} {counts[name]:10}{note}")
    for name, (_, where) in sorted(cover_exclusions.items()):
        if name not in counts:
            errors.append(f"{where}: cover point {name} does not exist")
    if data and not counts:
        errors.append("no cover points measured")
    reached = sum(1 for count in counts.values() if count)
    print(f"{reached} of {len(counts)} cover points reached, {len(cover_exclusions)} excluded, "
          f"{len(declared)} declared")
    print()

    # checks
    passed = failed = 0
    for name, hit, count in (("lines", figures[1], figures[0]),
                             ("branches", figures[3], figures[2])):
        value = percent(hit, count)
        if errors:
            print(f"FAIL {name}: {value:.1f}% measured, not valid because of the errors below")
            failed += 1
        elif value < TARGET:
            print(f"FAIL {name}: {value:.1f}% below {TARGET:.0f}%")
            failed += 1
        else:
            print(f"PASS {name}: {value:.1f}%, target {TARGET:.0f}%")
            passed += 1
    if errors:
        print("FAIL cover points: not valid because of the errors below")
        failed += 1
    elif missed:
        print(f"FAIL cover points: {len(missed)} not reached: {' '.join(missed)}")
        failed += 1
    else:
        print(f"PASS cover points: {reached} reached, {len(counts) - reached} excluded")
        passed += 1
    for error in errors:
        print(f"error: {error}")
    print(f"coverage: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"error: {error}")
        print("coverage: 0 passed, 3 failed")
        sys.exit(1)
