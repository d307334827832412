#!/usr/bin/env python3
# =============================================================================
# report.py : figures of every laid-out unit and of the top
# =============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
EMPTY_CELL = re.compile(r"\[WARNING\] LEF Cell '([^']+)' ignored")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def elapsed(path):
    words = read(path).split()
    try:
        return float(words[-1])
    except (IndexError, ValueError):
        raise Missing(f"{path}: no run time")


def signoff_figures(text, path):
    figures = {}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if len(words) == 2:
            figures[words[0]] = float(words[1])
        elif len(words) == 3:
            figures[(words[0], words[1])] = float(words[2])
        else:
            raise Missing(f"{path}: unparsed line '{line}'")
    wanted = ["cells", "macros", "area", "die_width", "die_height", "die_area", "utilization", "unrouted"]
    wanted += [(f"{c}_{k}", corner) for corner in CORNERS for c in CHECKS for k in ("wns", "tns", "worst")]
    for key in wanted:
        if key not in figures:
            raise Missing(f"{path}: no figure {key}")
    return figures


def router_violations(log, path):
    counts = re.findall(r"Number of violations = (\d+)", log)
    if "Complete detail routing" not in log or not counts:
        raise Missing(f"{path}: no final violation count")
    return int(counts[-1])


# The merge leaves a macro empty only where its name matches GDS_ALLOW_EMPTY,
# and ends with an error on any other empty or orphan cell.
def merged_gds(results, logs):
    gds = results / "6_final.gds"
    if not gds.is_file() or gds.stat().st_size == 0:
        raise Missing(f"{gds} is missing or empty")
    log_path = logs / "6_1_merge.log"
    log = read(log_path)
    if "[ERROR]" in log or "No orphan cells" not in log:
        raise Missing(f"{log_path}: the merge reports an error")
    return gds.stat().st_size, sorted(set(EMPTY_CELL.findall(log)))


# The proof counts only where its report and exit code agree on a pass, and
# only for the netlist that the flow routed last.
def proof(folder, routed):
    report_path = folder / "report.json"
    if not report_path.is_file():
        return "missing", float("nan"), f"{report_path} is missing"
    try:
        report = json.loads(report_path.read_text())
        verdict = report["verdict"]
        exit_code = int(report["exit_code"])
        wall = float(report["resources"]["wall_s"])
    except (ValueError, KeyError, TypeError) as error:
        return "missing", float("nan"), f"{report_path} is not read: {error}"

    exit_path = folder / "exit"
    if not exit_path.is_file() or read(exit_path).strip() != str(exit_code):
        return "fail", wall, f"{exit_path} does not hold the report's exit code {exit_code}"
    proved = folder / "in" / "net.v"
    if not proved.is_file() or not routed.is_file() or proved.read_bytes() != routed.read_bytes():
        return "fail", wall, f"{proved} is not the routed netlist {routed}"

    seconds = elapsed(folder / "seconds") if (folder / "seconds").is_file() else wall
    if verdict != "EQUIVALENT" or exit_code != 0:
        return "fail", seconds, f"{report_path}: {verdict}, exit {exit_code}: {report.get('why', '')}"
    marked = (folder / "x_dont_care").is_file()
    return ("pass x" if marked else "pass"), seconds, f"{report_path}: {verdict}, exit 0"


def unit_row(build, unit, with_gds):
    base = build / unit / "flow"
    results = base / "results" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"

    signoff_path = reports / "6_signoff.rpt"
    figures = signoff_figures(read(signoff_path), signoff_path)
    route_log = logs / "5_2_route.log"
    drc = router_violations(read(route_log), route_log)
    drc_entries = read(reports / "5_route_drc.rpt").count("violation type")
    if drc_entries != drc:
        raise Missing(f"{unit}: the router counted {drc} violations, its report lists {drc_entries}")
    seconds = elapsed(base / "seconds")

    equivalence, eq_seconds, eq_note = proof(build / unit / "eq", results / "6_final.v")

    row = {
        "unit": unit,
        "cells": int(figures["cells"]),
        "macros": int(figures["macros"]),
        "area": figures["area"],
        "die": (figures["die_width"], figures["die_height"]),
        "utilization": figures["utilization"],
        "drc": drc,
        "unrouted": int(figures["unrouted"]),
        "eq": equivalence,
        "minutes": seconds / 60,
        "eq seconds": eq_seconds,
        "eq note": eq_note,
        "gds": merged_gds(results, logs) if with_gds else None,
    }
    for corner in CORNERS:
        for check in CHECKS:
            row[f"{check} {corner}"] = (figures[(f"{check}_wns", corner)], figures[(f"{check}_tns", corner)],
                                        figures[(f"{check}_worst", corner)])
    return row


def passes(row):
    timing = all(row[f"{c} {k}"][0] >= 0 for c in CHECKS for k in CORNERS)
    return timing and row["drc"] == 0 and row["unrouted"] == 0 and row["eq"].startswith("pass")


def main():
    arguments = sys.argv[1:]
    with_gds = "--gds" in arguments
    arguments = [word for word in arguments if word != "--gds"]
    build = Path(arguments[0])
    units = arguments[1:]

    header = f"{'unit':<10}{'cells':>8}{'macros':>7}{'area um2':>10}{'die um':>16}{'util %':>7}"
    for corner in CORNERS:
        for check in CHECKS:
            header += f"{check + ' ' + corner + ' worst/tns':>22}"
    header += f"{'drc':>5}{'unrouted':>9}{'equiv':>9}{'pnr min':>8}{'eq s':>7}  result"
    print(header)

    failed = 0
    for unit in units:
        try:
            row = unit_row(build, unit, with_gds)
        except Missing as error:
            print(f"{unit:<10}missing: {error}")
            failed += 1
            continue
        die = f"{row['die'][0]:.1f} x {row['die'][1]:.1f}"
        line = f"{unit:<10}{row['cells']:>8}{row['macros']:>7}{row['area']:>10.0f}{die:>16}{row['utilization']:>7.1f}"
        for corner in CORNERS:
            for check in CHECKS:
                wns, tns, worst = row[f"{check} {corner}"]
                line += f"{f'{worst:.1f} / {tns:.1f}':>22}"
        line += f"{row['drc']:>5}{row['unrouted']:>9}{row['eq']:>9}{row['minutes']:>8.1f}{row['eq seconds']:>7.0f}"
        line += "  pass" if passes(row) else "  FAIL"
        if not passes(row):
            failed += 1
        print(line)
        print(f"{'':<10}equivalence {row['eq note']}")
        if row["gds"] is not None:
            size, empty = row["gds"]
            print(f"{'':<10}merged GDS {size / 2**20:.1f} MiB, empty macros: {' '.join(empty) or 'none'}")

    print("pass x: the reference's unknown values were taken as don't-care in the proof")
    print(f"pnr: {len(units) - failed} of {len(units)} layouts pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
