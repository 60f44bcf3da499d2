#!/usr/bin/env python3
"""Mutant run"""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
TABLE = REPO_ROOT / "dv" / "mutants" / "mutants.csv"
CHOSEN = REPO_ROOT / "dv" / "mutants" / "chosen.csv"
WAIVERS = REPO_ROOT / "dv" / "mutants" / "waivers.csv"
MAX_WAIVERS = 2
STATUSES = ("ci", "equivalent", "waived", "survived", "pending")
CHOSEN_STATUSES = ("ci", "pending")

# Rows start by the kind of their test, longest first, so that no long row starts last
RUN_ORDER = ("dv/top/test_stream.py", "dv/top/", "dv/units/")

# Only a failing cocotb test counts as a kill, which includes the cycle watchdogs of the
# benches and the bound assertions. A build error or a crash outside the tests does not.
COCOTB_SUITES = "cocotb tests"


def read_csv(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(lines))


def code_of(line):
    return line.split("//", 1)[0].strip()


def locate(lines, row):
    """Index of the row's line, None if it is gone.

    The occurrence column gives the line as the k-th of n lines with the old text in the
    drawn file. While the file still holds n such lines, the k-th is taken, so edits that
    move lines do not matter. Otherwise the nearest line with the text to the drawn line
    number is taken, and two at the same distance count as gone.
    """
    matches = [i for i, line in enumerate(lines) if code_of(line) == row["old"]]
    if not matches:
        return None
    position, _, count = (row.get("occurrence") or "").partition("/")
    if count and len(matches) == int(count):
        return matches[int(position) - 1]
    drawn = int(row["line"]) - 1
    nearest = min(matches, key=lambda i: abs(i - drawn))
    ties = [i for i in matches if abs(i - drawn) == abs(nearest - drawn)]
    return nearest if len(ties) == 1 else None


def prepare(row, folder):
    """Copy the sources into folder and apply the row there, False if its line is gone."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(REPO_ROOT / "rtl", folder / "rtl")
    shutil.copytree(REPO_ROOT / "dv", folder / "dv",
                    ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    shutil.copy2(REPO_ROOT / "pytest.ini", folder / "pytest.ini")

    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return False
    line = lines[index]
    start = line.index(row["old"])
    lines[index] = line[:start] + row["new"] + line[start + len(row["old"]):]
    target.write_text("".join(lines))
    return True


def failing_cocotb_tests(build):
    """Names and messages of the failed cocotb tests in the result files under build."""
    failures = []
    for path in sorted(build.rglob("*.xml")):
        root = ElementTree.parse(path).getroot()
        if root.get("name") != COCOTB_SUITES:
            continue
        for case in root.iter("testcase"):
            for problem in case.findall("failure") + case.findall("error"):
                message = (problem.get("message") or "").splitlines()
                failures.append(f"{case.get('name')}: {message[0] if message else '(no message)'}")
    return failures


def verdict(returncode, report, build):
    """Result of one pytest run from the cocotb results, the exit code and the JUnit report."""
    killers = failing_cocotb_tests(build) if build.exists() else []
    if killers:
        return "killed", killers[0]
    if not report.exists():
        return "error", "no test report"
    cases = list(ElementTree.parse(report).getroot().iter("testcase"))
    if not cases:
        return "error", "no test ran, or only tests marked regress"
    for case in cases:
        if case.findall("failure") or case.findall("error"):
            return "error", f"{case.get('name')} failed outside the tests (build error or crash)"
    if returncode != 0:
        return "error", f"pytest exited with {returncode}"
    return "survived", f"{len(cases)} test runs passed"


def start_order(rows, test=None):
    """Rows in the order they start, with the leading row of each later row's test.

    The first row of every test starts first and compiles the model of that test without
    help from the compile cache. The later rows of a test follow and find most of their
    objects in the cache, because a mutant changes only a few files of the C++. Each part
    runs the longest kind of test first.
    """
    def kind(row):
        node = test or row["test"]
        return next((index for index, prefix in enumerate(RUN_ORDER) if node.startswith(prefix)),
                    len(RUN_ORDER))

    leaders = {}
    first, later = [], []
    for row in rows:
        node = test or row["test"]
        (later if node in leaders else first).append(row)
        leaders.setdefault(node, row["id"])
    ordered = sorted(first, key=kind) + sorted(later, key=kind)
    return [(row, None if row in first else leaders[test or row["test"]]) for row in ordered]


def wait_for_model(leader, root, finished, since):
    """Wait until the leading row of a test has built its model or finished.

    A times.log older than since is left from an earlier run and does not count.
    """
    times = root / leader / "build" / "sim" / "times.log"
    while not finished[leader].is_set():
        try:
            if times.stat().st_mtime >= since and "build ready" in times.read_text():
                return
        except FileNotFoundError:
            pass
        time.sleep(2)


def run_row(row, root, timeout, test=None):
    folder = root / row["id"]
    selection = [] if test else ["-m", "not regress"]
    test = test or row["test"]
    started = time.monotonic()
    print(f"[mutants] {row['id']} {row['unit']}:{row['line']} against {test}", flush=True)
    if not prepare(row, folder):
        print(f"[mutants] {row['id']} line gone", flush=True)
        return row, "line gone", "old text not found on its line", 0.0

    # Run the row's test on the copy. A row's own test runs without the regress tests, so a
    # row whose test has left make test ends in an error instead of a kill that CI never sees.
    report = folder / "junit.xml"
    command = [sys.executable, "-m", "pytest", *test.split(), "-q", "-p", "no:cacheprovider",
               *selection, f"--junitxml={report}"]
    # Build the copies without coverage counters, which only the verdict would pay for, and
    # without C++ optimization, because each copy is compiled for one run. Every copy
    # shares the compile cache of the build folder. cocotb stops a simulation at its first
    # failed test, because one failure decides the kill.
    environment = dict(os.environ, BDF_BUILD_DIR=str(folder / "build"), BDF_COVERAGE="0",
                       BDF_UNOPTIMIZED="1", PYTHONDONTWRITEBYTECODE="1", TMPDIR="/tmp",
                       CCACHE_DIR=os.environ.get("CCACHE_DIR", str(root.parent / "ccache")),
                       COCOTB_MAX_FAILURES="1")
    with (folder / "pytest.log").open("w") as log:
        process = subprocess.Popen(command, cwd=folder, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            print(f"[mutants] {row['id']} time-out after {timeout} s", flush=True)
            return row, "time-out", f"no result after {timeout} s", time.monotonic() - started
    result, detail = verdict(process.returncode, report, folder / "build")

    # A copy's models serve its one run: delete them, keeping its logs and results
    for simulator in ("verilator", "icarus"):
        shutil.rmtree(folder / "build" / "sim" / simulator / "models", ignore_errors=True)

    # Name the bound assertion that stopped the simulator
    fired = re.search(r"Assertion failed in (\S+?):", (folder / "pytest.log").read_text())
    if result == "killed" and fired and "shut down the simulation" in detail:
        detail = f"{detail.split(':', 1)[0]}: assertion {fired.group(1)}"
    seconds = time.monotonic() - started
    print(f"[mutants] {row['id']} {result} in {seconds:.0f} s ({detail})", flush=True)
    return row, result, detail, seconds


def check_statuses(table, waivers):
    """Stop on a status that is not known or on waivers that do not match the table."""
    unknown = [row["id"] for row in table if row["status"] not in STATUSES]
    if unknown:
        sys.exit(f"[mutants] unknown status in {', '.join(unknown)}")
    waived = {row["id"] for row in table if row["status"] == "waived"}
    if len(waivers) > MAX_WAIVERS or not all(waivers.values()):
        sys.exit(f"[mutants] at most {MAX_WAIVERS} waivers, each with a reason")
    if waived != set(waivers):
        sys.exit("[mutants] waivers.csv must list exactly the rows with status waived")


def check_chosen(chosen, table):
    """Stop on a chosen row that is not ci or pending, or that takes the id of another row."""
    wrong = [row["id"] for row in chosen if row["status"] not in CHOSEN_STATUSES]
    if wrong:
        sys.exit(f"[mutants] chosen rows must be ci or pending: {', '.join(wrong)}")
    ids = [row["id"] for row in table + chosen]
    repeated = sorted({name for name in ids if ids.count(name) > 1})
    if repeated:
        sys.exit(f"[mutants] rows with the same id: {', '.join(repeated)}")


def report_other_rows(table, waivers):
    """Say what happens to every row that make mutants does not run against its test."""
    pending = [row["id"] for row in table if row["status"] == "pending"]
    if pending:
        sys.exit(f"[mutants] {', '.join(pending)} not run to a result yet")
    for row in table:
        if row["status"] == "equivalent":
            print(f"[mutants] {row['id']} equivalent, proved by dv/mutants/proofs/prove.py")
        elif row["status"] == "waived":
            print(f"[mutants] {row['id']} waived: {waivers[row['id']]}")
        elif row["status"] == "survived":
            print(f"[mutants] {row['id']} survives every test, a check is missing")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", nargs="+",
                        help="rows to run, all ci rows of both tables by default")
    parser.add_argument("-j", "--jobs", type=int,
                        default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=900, help="seconds per row")
    parser.add_argument("--test", help="pytest node to run instead of the rows' own tests")
    args = parser.parse_args()

    # Select the rows and read the waivers
    table = read_csv(TABLE)
    waivers = {entry["id"]: entry["reason"].strip() for entry in read_csv(WAIVERS)} \
        if WAIVERS.exists() else {}
    check_statuses(table, waivers)

    # Add the chosen rows, which run like the drawn ci rows
    chosen = read_csv(CHOSEN)
    check_chosen(chosen, table)
    table = table + chosen
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in table}
        if unknown:
            sys.exit(f"[mutants] unknown rows: {', '.join(sorted(unknown))}")
        rows = [row for row in table if row["id"] in args.ids]
    else:
        rows = [row for row in table if row["status"] == "ci"]
        report_other_rows(table, waivers)
    if not rows:
        sys.exit("[mutants] no rows selected")

    # Run the rows in parallel, each in its own folder
    root = Path(os.environ.get("BDF_BUILD_DIR", REPO_ROOT / "build")).resolve() / "mutants"
    print(f"[mutants] {len(rows)} rows, {args.jobs} at a time, in {root}", flush=True)
    started = time.monotonic()
    finished = {row["id"]: threading.Event() for row in rows}
    since = time.time()

    # Let a later row start its compile only once the leading row's objects are in the cache
    def run_in_turn(entry):
        row, leader = entry
        if leader:
            wait_for_model(leader, root, finished, since)
        try:
            return run_row(row, root, args.timeout, args.test)
        finally:
            finished[row["id"]].set()

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = pool.map(run_in_turn, start_order(rows, args.test))
        results = sorted(done, key=lambda result: rows.index(result[0]))

    # Print the summary
    failed = 0
    tests = [args.test or row["test"] for row, _, _, _ in results]
    width = max(len(test) for test in tests)
    print(f"\n{'id':4} {'unit':20} {'class':8} {'test':{width}} {'result':16} {'time':>6}  detail")
    for (row, result, detail, seconds), test in zip(results, tests):
        if result != "killed":
            failed += 1
        print(f"{row['id']:4} {row['unit']:20} {row['class']:8} {test:{width}} {result:16} "
              f"{seconds:5.0f}s  {detail[:90]}")
    killed = sum(result == "killed" for _, result, _, _ in results)
    print(f"\n[mutants] {killed} of {len(results)} killed, {failed} failing, "
          f"{time.monotonic() - started:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
