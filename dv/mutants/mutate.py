#!/usr/bin/env python3
# =============================================================================
# mutate.py : draw, apply and run one-line RTL mutants
# =============================================================================
"""Planted-bug (mutant) flow.

draw: picks lines of rtl/ once with shuf (fixed random source), half of them in
control logic, and picks each line's fault from a fixed operator list. Rows are
appended to mutants.tsv, never redrawn.
run:  applies each enabled row to a copy of the tree and runs the row's test,
with --changed only the rows of units whose RTL differs from the record of the
last full run, and with --full every row of the table.
record: writes that record (baseline.txt) after a full run that passed.
follow: moves each row whose line has moved (or was only re-spaced) to the one
line of rtl/ that holds its text, and lists the rows whose text is gone.
"""
import argparse
import hashlib
import os
import re
import select
import shutil
import signal
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
TABLE = os.path.join(HERE, "mutants.tsv")
ENABLED = os.path.join(HERE, "enabled.txt")
WAIVERS = os.path.join(HERE, "waivers.tsv")
PROVED = os.path.join(HERE, "proved.tsv")
BASELINE = os.path.join(HERE, "baseline.txt")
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
    classes = (args.klass,) if args.klass else ("control", "data")
    for klass in classes:
        keys = ["%s:%d" % (row[0], row[1]) for row in pool if row[5] == klass]
        for key in shuf(keys, args.count // len(classes), args.seed + klass):
            path, number = key.rsplit(":", 1)
            row = next(r for r in pool if r[0] == path and r[1] == int(number))
            new = re.sub(row[3], row[4], row[2].split("//")[0], count=1).rstrip()
            ident = "M%02d" % (max([int(r[0][1:]) for r in rows] + [0]) + 1)
            unit = unit_of(path)
            rows.append([ident, unit, klass, path, number, row[2], new, test_of(unit)])
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(str(field) for field in row) + "\n")
    print("draw: %d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


# a failing check of a harness, which ends a planted-bug run at once
FAILING = re.compile(r"^FAIL\b|\sFAIL$|\bFAILED$|Assertion failed|watchdog")
BUILD_ERROR = re.compile(r"%Error|error:|No rule to make target")
# The tests that run longest start first. A top-level test runs its cases
# one at a time, shortest first, because a planted bug that hangs the engine
# makes every case run to its cycle watchdog.
LONGEST = ("test-top", "test-seq")
TOP_JOBS = 1


SIGNALS = (signal.SIGHUP, signal.SIGINT, signal.SIGTERM)


class Stopped(Exception):
    """A signal that ends the run, raised in the main thread."""


def on_signal(number, _frame):
    raise Stopped(number)


class Slots:
    """Job slots from make's job server, or a fixed number without one."""

    def __init__(self, jobs):
        self.fd = None
        found = re.findall(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if found and os.path.exists(found[-1]):
            # Non-blocking, so that a token another client took between the
            # select and the read does not hold the main thread.
            self.fd = os.open(found[-1], os.O_RDWR | os.O_NONBLOCK)
        # the slot make granted to this recipe, or the fixed count
        self.free = 1 if self.fd is not None else jobs
        # tokens taken from the server and not yet handed back
        self.held = []
        self.lock = threading.Condition()

    def take(self, count):
        """Slots for one row: None for the recipe's own slot, else a token."""
        taken = []
        while count > 0:
            with self.lock:
                if self.free > 0:
                    self.free -= 1
                    count -= 1
                    taken.append(None)
                    continue
                if self.fd is None:
                    self.lock.wait(1)
                    continue
            ready, _, _ = select.select([self.fd], [], [], 1)
            if not ready:
                continue
            # no signal between the read and the record of the token
            signal.pthread_sigmask(signal.SIG_BLOCK, SIGNALS)
            try:
                token = os.read(self.fd, 1)
                if token:
                    with self.lock:
                        self.held.append(token)
                    taken.append(token)
                    count -= 1
            except BlockingIOError:
                pass
            finally:
                signal.pthread_sigmask(signal.SIG_UNBLOCK, SIGNALS)
        return taken

    def give(self, taken):
        with self.lock:
            for token in taken:
                if token is None:
                    self.free += 1
                elif token in self.held:
                    self.held.remove(token)
                    os.write(self.fd, token)
            self.lock.notify_all()

    def close(self):
        """Hand back every token still held, whatever ended the run."""
        with self.lock:
            if self.held:
                os.write(self.fd, b"".join(self.held))
            self.held = []
            self.lock.notify_all()


# test processes still running, which a signal stops
running = set()
running_lock = threading.Lock()
stopping = threading.Event()


def stop(process):
    """Stop every process of a run, which has a session of its own."""
    for sig, wait in ((signal.SIGTERM, 10), (signal.SIGKILL, None)):
        try:
            os.killpg(process.pid, sig)
        except ProcessLookupError:
            return
        try:
            process.wait(timeout=wait)
            return
        except subprocess.TimeoutExpired:
            continue


def stop_all():
    with running_lock:
        stopping.set()
        processes = list(running)
    for process in processes:
        stop(process)


def run_test(work, test, timeout):
    """Run the row's test, ending it at its first failing check."""
    # Line buffering lets the first failing line show at once. The job server
    # is left out, so the test keeps to the slots its row took.
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS")}
    # One top-level build with the fault injector in place of two, because the
    # build costs more than the few cases that a planted bug lets run.
    env.update(TOP_FAIL_FAST="1", TOP_JOBS=str(TOP_JOBS), TOP_FAULT_SEPARATE="0")
    process = subprocess.Popen(["stdbuf", "-oL", "-eL", "make", "-s", test], cwd=work,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True, env=env)
    with running_lock:
        running.add(process)
        if stopping.is_set():
            stop(process)
    lines = []
    failing = []
    expired = threading.Event()
    timer = threading.Timer(timeout, lambda: (expired.set(), stop(process)))
    timer.start()
    try:
        for line in process.stdout:
            lines.append(line)
            if FAILING.search(line.rstrip()):
                failing.append(line.strip())
                stop(process)
                break
    finally:
        timer.cancel()
        process.stdout.close()
        process.wait()
        with running_lock:
            running.discard(process)
    with open(os.path.join(work, "test.log"), "w") as handle:
        handle.writelines(lines)
    if failing:
        return "killed", failing[0]
    if expired.is_set():
        return "timeout", ""
    if process.returncode == 0:
        return "survived", ""
    output = "".join(lines)
    if BUILD_ERROR.search(output) and not re.search(r"\d+ passed, [1-9]\d* failed|mismatch", output, re.I):
        return "no-build", ""
    return "killed", "exit code %d" % process.returncode


def run_one(row, timeout, build):
    ident, unit, _, path, number, old, new, test = row
    work = os.path.join(os.path.abspath(build), "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    # a build folder inside the tree is not copied into itself
    skip = {"build", ".git", os.path.relpath(os.path.abspath(build), ROOT).split(os.sep)[0]}
    for item in sorted(os.listdir(ROOT)):
        if item in skip:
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
        return ident, "line-gone", ""
    lines[index] = new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS")}
    build = subprocess.run(["make", "-s", "lint-verilator"], cwd=work, capture_output=True, text=True,
                           env=env)
    if build.returncode != 0:
        return ident, "no-build", ""
    outcome, evidence = run_test(work, test, timeout)
    if outcome == "killed":
        shutil.rmtree(work, ignore_errors=True)
    return ident, outcome, evidence


def run_rows(args, rows):
    """Every row at once as slots allow, longest tests first."""
    slots = Slots(args.jobs)
    ordered = sorted(rows, key=lambda row: LONGEST.index(row[7]) if row[7] in LONGEST else len(LONGEST))
    outcomes = {}

    def work(row, tokens):
        try:
            outcomes[row[0]] = run_one(row, args.timeout, args.build)
        except Exception as error:  # a row that could not run fails
            outcomes[row[0]] = (row[0], "error", str(error))
        finally:
            slots.give(tokens)
        ident, outcome, evidence = outcomes[row[0]]
        print("mutant %s: ran, %s%s" % (ident, outcome, " (%s)" % evidence[:120] if evidence else ""),
              flush=True)

    # A signal stops the tests, and every token goes back before the exit.
    pool = ThreadPoolExecutor(max_workers=len(rows) or 1)
    try:
        for row in ordered:
            tokens = slots.take(TOP_JOBS if row[7] == "test-top" else 1)
            try:
                pool.submit(work, row, tokens)
            except BaseException:
                slots.give(tokens)
                raise
        pool.shutdown(wait=True)
    except BaseException:
        stop_all()
        pool.shutdown(wait=False, cancel_futures=True)
        raise
    finally:
        slots.close()
    return [outcomes[row[0]][:2] for row in rows]


def read_set(path, column=0):
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        return {line.split("\t")[0]: line.split("\t")[column].strip()
                for line in handle.read().splitlines()[1:] if line}


# ---------------------------------------------------------------------------
# RTL of each unit against the last full run
# ---------------------------------------------------------------------------

class Unusable(Exception):
    """A record or table that cannot be used, which fails the run."""


def blob(data):
    """Git's blob hash of a file's bytes, as git rev-parse COMMIT:FILE gives it."""
    return hashlib.sha1(b"blob %d\0" % len(data) + data).hexdigest()


def unit_files(unit, names):
    return sorted(name for name in names
                  if name == "lzp_%s.sv" % unit or (name.startswith("lzp_%s_" % unit) and name.endswith(".sv")))


def rtl_blobs(commit=None):
    """Blob of every .sv file of rtl/, in the tree or in a commit."""
    if not commit:
        blobs = {}
        for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
            if name.endswith(".sv"):
                with open(os.path.join(ROOT, "rtl", name), "rb") as handle:
                    blobs[name] = blob(handle.read())
        return blobs
    listing = subprocess.run(["git", "ls-tree", commit, "rtl/"], cwd=ROOT, capture_output=True, text=True)
    if listing.returncode != 0 or not listing.stdout.strip():
        raise Unusable("git ls-tree %s rtl/ failed: %s" % (commit, listing.stderr.strip()))
    blobs = {}
    for line in listing.stdout.splitlines():
        info, path = line.split("\t", 1)
        if path.endswith(".sv"):
            blobs[os.path.basename(path)] = info.split()[2]
    return blobs


def unit_blobs(table, blobs):
    """Blobs grouped by the units of the table, and the files of no unit under '-'.

    Every row must name a file of its own unit, so that a change to the
    row's line always marks its unit changed."""
    units = {}
    for row in table:
        ident, unit, path = row[0], row[1], row[3]
        files = unit_files(unit, blobs)
        if not files:
            raise Unusable("unit %s of row %s has no file rtl/lzp_%s.sv or rtl/lzp_%s_*.sv" % (unit, ident, unit, unit))
        if os.path.dirname(path) != "rtl" or os.path.basename(path) not in files:
            raise Unusable("row %s names %s, which is not a file of unit %s" % (ident, path, unit))
        units[unit] = {"rtl/" + name: blobs[name] for name in files}
    owned = {path for files in units.values() for path in files}
    rest = {"rtl/" + name: value for name, value in blobs.items() if "rtl/" + name not in owned}
    if rest:
        units["-"] = rest
    return units


def read_baseline():
    """The source line of the record and its blobs by unit."""
    if not os.path.exists(BASELINE):
        raise Unusable("no record of the last full run in %s" % os.path.relpath(BASELINE, ROOT))
    source = ""
    units = {}
    with open(BASELINE) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if text.startswith("# source: "):
                source = text[len("# source: "):]
            if not text.strip() or text.startswith("#") or text == "unit\tfile\tblob":
                continue
            fields = text.split("\t")
            if len(fields) != 3 or not re.fullmatch(r"[0-9a-f]{40}", fields[2]):
                raise Unusable("line %d of %s cannot be read" % (number, os.path.relpath(BASELINE, ROOT)))
            units.setdefault(fields[0], {})[fields[1]] = fields[2]
    if not source or not units:
        raise Unusable("%s has no source line or no file" % os.path.relpath(BASELINE, ROOT))
    return source, units


def write_baseline(units, source):
    rule = "# " + "=" * 77
    with open(BASELINE, "w") as handle:
        handle.write("%s\n# baseline.txt : unit RTL at the last full planted-bug run\n%s\n\n" % (rule, rule))
        handle.write("# Written by mutate.py record (make mutants-record), not by hand. Unit '-'\n"
                     "# holds the files of no unit of the table, which mark no unit changed.\n")
        handle.write("# source: %s\n\nunit\tfile\tblob\n" % source)
        for unit in sorted(units, key=lambda name: (name == "-", name)):
            for path in sorted(units[unit]):
                handle.write("%s\t%s\t%s\n" % (unit, path, units[unit][path]))


def changes(table):
    """Units whose files differ from the record, and changed files of no unit."""
    source, before = read_baseline()
    now = unit_blobs(table, rtl_blobs())
    changed = sorted(unit for unit in now if unit != "-" and before.get(unit) != now[unit])
    old, new = before.get("-", {}), now.get("-", {})
    shared = sorted(path for path in set(old) | set(new) if old.get(path) != new.get(path))
    return source, changed, shared


# ---------------------------------------------------------------------------
# Selection and verdicts
# ---------------------------------------------------------------------------

def selected(args, announce=False):
    """Rows to run, rows left out as unchanged, and the count not enabled.

    --full takes every row of the table, else the rows of enabled.txt. Rows
    named by --only run whatever the record says. --changed keeps the rows
    of units changed since the last full run."""
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}
    table = read_table()
    rows = [row for row in table if args.full or row[1] in enabled]
    skipped = len(table) - len(rows)
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    unchanged = []
    if args.changed and not args.only:
        source, changed, shared = changes(table)
        unchanged = [row for row in rows if row[1] not in changed]
        rows = [row for row in rows if row[1] in changed]
        if announce:
            print("mutants: last full run on %s (%s)" % (source, os.path.relpath(BASELINE, ROOT)))
            print("mutants: units changed since: %s" % (" ".join(changed) or "none"))
            for path in shared:
                print("mutants: %s, a file of no unit, has changed as well, which marks no unit changed" % path)
    return table, rows, unchanged, skipped


def verdict(ident, outcome, waived, proved, build):
    """Whether the row passes, and a note."""
    if outcome == "killed":
        return True, ""
    if outcome == "survived" and ident in waived:
        return True, " (waived)"
    if outcome == "survived" and ident in proved:
        status = os.path.join(build, "formal", proved[ident], "status")
        result = open(status).read().split()[:1] if os.path.exists(status) else []
        if result == ["PASS"]:
            return True, " (proved equivalent by %s)" % proved[ident]
        return False, " (proof %s has not passed: run make formal first)" % proved[ident]
    return False, ""


def report(table, rows, unchanged, skipped, outcomes, build):
    waived = read_set(WAIVERS)
    # rows proved equivalent, each by a proof of make formal that must have passed
    proved = read_set(PROVED, 1)
    failed = 0
    for ident, outcome in outcomes:
        passes, note = verdict(ident, outcome, waived, proved, build)
        failed += 0 if passes else 1
        print("mutant %s: %s%s" % (ident, outcome, note))
    for row in unchanged:
        print("mutant %s: not run: unit unchanged since the last full run" % row[0])
    print("mutants: %d rows, %d run, %d not run (unit unchanged), %d in units not yet enabled"
          % (len(table), len(rows), len(unchanged), skipped))
    if not rows and unchanged:
        print("mutants: no row ran, because no unit changed since the last full run")
    print("mutants: %d passed, %d failed" % (len(rows) - failed, failed))
    return 1 if failed else 0


def failing(message):
    print("mutants: %s" % message)
    print("mutants: 0 passed, 1 failed")
    return 1


def snapshot_path(record):
    return os.path.splitext(record)[0] + "-rtl.tsv"


def run(args):
    try:
        table, rows, unchanged, skipped = selected(args, announce=True)
        if args.full and args.record:
            # the RTL the copies are made from, for make mutants-record
            with open(snapshot_path(args.record), "w") as handle:
                for name, value in rtl_blobs().items():
                    handle.write("rtl/%s\t%s\n" % (name, value))
    except Unusable as error:
        return failing(str(error))
    if not table:
        return failing("table is empty")
    outcomes = run_rows(args, rows)
    if args.record:
        with open(args.record, "w") as handle:
            handle.write("id\toutcome\n")
            for ident, outcome in outcomes:
                handle.write("%s\t%s\n" % (ident, outcome))
            for row in unchanged:
                handle.write("%s\tunchanged\n" % row[0])
    if args.no_report:
        return 0
    return report(table, rows, unchanged, skipped, outcomes, args.build)


def report_record(args):
    table, rows, _, skipped = selected(args)
    recorded = read_set(args.record, 1)
    if not table or not recorded:
        return failing("no outcomes in %s" % args.record)
    # a row the runs did not record fails
    unchanged = [row for row in rows if recorded.get(row[0]) == "unchanged"]
    rows = [row for row in rows if recorded.get(row[0]) != "unchanged"]
    outcomes = [(row[0], recorded.get(row[0], "not-run")) for row in rows]
    return report(table, rows, unchanged, skipped, outcomes, args.build)


def proofs(args):
    """The proof targets that the rows to run rely on."""
    try:
        _, rows, _, _ = selected(args)
    except Unusable as error:
        print("mutants: %s" % error, file=sys.stderr)
        return 1
    proved = read_set(PROVED, 1)
    print(" ".join(sorted({"formal-run-" + proved[row[0]] for row in rows if row[0] in proved})))
    return 0


def listing(args):
    try:
        table, rows, unchanged, skipped = selected(args, announce=True)
    except Unusable as error:
        print("mutants: %s" % error)
        return 1
    chosen = {row[0] for row in rows}
    for row in table:
        if row[0] in chosen:
            print("mutant %s: %s, runs %s" % (row[0], row[1], row[7]))
        elif row in unchanged:
            print("mutant %s: %s, not run: unit unchanged since the last full run" % (row[0], row[1]))
    print("mutants: %d rows, %d to run, %d not run (unit unchanged), %d in units not yet enabled"
          % (len(table), len(rows), len(unchanged), skipped))
    return 0


def record(args):
    """Write baseline.txt from a commit, or from make mutants once it passed."""
    table = read_table()
    try:
        if args.commit:
            full = subprocess.run(["git", "rev-parse", "--short", args.commit], cwd=ROOT,
                                  capture_output=True, text=True).stdout.strip()
            units = unit_blobs(table, rtl_blobs(args.commit))
            write_baseline(units, "RTL of commit %s" % (full or args.commit))
            print("record: %d files of %d units from commit %s" % (
                sum(len(files) for unit, files in units.items() if unit != "-"),
                len([unit for unit in units if unit != "-"]), full or args.commit))
            return 0
        recorded = read_set(args.record, 1)
        waived = read_set(WAIVERS)
        proved = read_set(PROVED, 1)
        # every row of the table, each with a verdict that passes
        missing = [row[0] for row in table if recorded.get(row[0]) in (None, "unchanged")]
        failed = [row[0] for row in table if row[0] not in missing
                  and not verdict(row[0], recorded[row[0]], waived, proved, args.build)[0]]
        if not table or missing or failed:
            print("record: no full run that passed in %s (rows not run: %s, rows failed: %s)"
                  % (args.record, " ".join(missing) or "none", " ".join(failed) or "none"))
            return 1
        now = rtl_blobs()
        with open(snapshot_path(args.record)) as handle:
            ran = dict(line.rstrip("\n").split("\t") for line in handle if line.strip())
        if ran != {"rtl/" + name: value for name, value in now.items()}:
            print("record: rtl/ has changed since make mutants ran, so it must run again")
            return 1
        head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                              capture_output=True, text=True).stdout.strip()
        dirty = subprocess.run(["git", "status", "--porcelain", "rtl"], cwd=ROOT,
                               capture_output=True, text=True).stdout.strip()
        source = "RTL of commit %s%s, run by make mutants" % (head or "unknown",
                                                              " with changes not committed" if dirty else "")
        write_baseline(unit_blobs(table, now), source)
        print("record: %s written, %s" % (os.path.relpath(BASELINE, ROOT), source))
        return 0
    except (Unusable, OSError, ValueError) as error:
        print("record: %s" % error)
        return 1


def squeeze(text):
    return " ".join(text.split())


def respaced(old, new, line):
    """The row's fault applied to a re-spaced copy of its line."""
    left, right = squeeze(old), squeeze(new)
    start = 0
    while start < min(len(left), len(right)) and left[start] == right[start]:
        start += 1
    end = 0
    while end < min(len(left), len(right)) - start and left[-1 - end] == right[-1 - end]:
        end += 1
    # raw index of every character of the squeezed line
    raw = line.rstrip()
    index = []
    squeezed = ""
    for position, char in enumerate(raw):
        if char.isspace():
            if squeezed and not squeezed.endswith(" ") and raw[position + 1:].strip():
                squeezed += " "
                index.append(position)
            continue
        if not squeezed and char.isspace():
            continue
        squeezed += char
        index.append(position)
    if squeezed != left:
        return None
    first = index[start] if start < len(index) else len(raw)
    last = index[len(left) - end] if len(left) - end < len(index) else len(raw)
    return raw[:first] + right[start:len(right) - end] + raw[last:]


def follow(args):
    table = read_table()
    texts = {}
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if name.endswith(".sv"):
            with open(os.path.join(ROOT, "rtl", name)) as handle:
                texts[os.path.join("rtl", name)] = handle.read().split("\n")
    gone = 0
    for row in table:
        ident, _, _, path, number, old, new, _ = row
        lines = texts.get(path, [])
        index = int(number) - 1
        if index < len(lines) and lines[index].rstrip() == old.rstrip():
            continue
        places = [(file, k) for file, body in texts.items() for k, text in enumerate(body)
                  if squeeze(text) == squeeze(old)]
        if len(places) > 1:
            same = [place for place in places if place[0] == path]
            places = same or places
            # the same occurrence as in the committed file, else the nearest line
            committed = subprocess.run(["git", "show", "HEAD:" + path], cwd=ROOT, capture_output=True,
                                       text=True).stdout.split("\n")
            before = [k for k, text in enumerate(committed) if squeeze(text) == squeeze(old)]
            if index in before and len(before) == len(places):
                places = [places[before.index(index)]]
            else:
                places = [min(places, key=lambda place: abs(place[1] - index))]
        if not places:
            gone += 1
            print("follow: %s text gone from %s" % (ident, path))
            continue
        file, k = places[0]
        text = texts[file][k]
        fault = new if text.rstrip() == old.rstrip() else respaced(old, new, text)
        if fault is None:
            gone += 1
            print("follow: %s could not re-space its fault at %s:%d" % (ident, file, k + 1))
            continue
        print("follow: %s %s:%s -> %s:%d" % (ident, path, number, file, k + 1))
        row[3], row[4], row[5], row[6] = file, str(k + 1), text.rstrip(), fault
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        for row in table:
            handle.write("\t".join(row) + "\n")
    return 1 if gone else 0


def selection(parser, changed=True):
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--full", action="store_true", help="every row of the table, enabled or not")
    if changed:
        parser.add_argument("--changed", action="store_true",
                            help="only the rows of units changed since the last full run")
    else:
        parser.set_defaults(changed=False)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    parser_draw = sub.add_parser("draw")
    parser_draw.add_argument("--count", type=int, default=30)
    parser_draw.add_argument("--seed", default="lanzhou-pka")
    parser_draw.add_argument("--class", dest="klass", choices=("control", "data"),
                             help="draw only this class, to replace rows of it that left the table")
    parser_run = sub.add_parser("run")
    parser_run.add_argument("--jobs", type=int, default=4)
    parser_run.add_argument("--timeout", type=int, default=900)
    parser_run.add_argument("--record", help="write each row's outcome to this file")
    parser_run.add_argument("--build", default=os.path.join(ROOT, "build"),
                            help="build folder of the copies and of the proofs")
    parser_run.add_argument("--no-report", action="store_true",
                            help="record the outcomes only, for a later report")
    selection(parser_run)
    parser_report = sub.add_parser("report")
    parser_report.add_argument("--record", required=True)
    parser_report.add_argument("--build", default=os.path.join(ROOT, "build"),
                               help="build folder of the proofs")
    selection(parser_report, changed=False)
    parser_proofs = sub.add_parser("proofs", help="print the proof targets of the rows to run")
    selection(parser_proofs)
    parser_list = sub.add_parser("list", help="print the rows to run without running them")
    selection(parser_list)
    parser_record = sub.add_parser("record", help="write baseline.txt")
    source = parser_record.add_mutually_exclusive_group(required=True)
    source.add_argument("--record", help="outcomes of make mutants, which must have passed")
    source.add_argument("--commit", help="take the blobs of this commit instead")
    parser_record.add_argument("--build", default=os.path.join(ROOT, "build"),
                               help="build folder of the proofs")
    sub.add_parser("follow")
    args = parser.parse_args()
    commands = {"draw": lambda: draw(args) or 0, "follow": lambda: follow(args),
                "report": lambda: report_record(args), "proofs": lambda: proofs(args),
                "list": lambda: listing(args), "record": lambda: record(args), "run": lambda: run(args)}
    return commands[args.command]()


if __name__ == "__main__":
    for number in SIGNALS:
        signal.signal(number, on_signal)
    try:
        sys.exit(main())
    except Stopped as stopped:
        print("mutants: stopped by signal %d" % stopped.args[0], flush=True)
        sys.exit(128 + stopped.args[0])
