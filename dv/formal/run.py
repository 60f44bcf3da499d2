#!/usr/bin/env python3
"""Formal proofs"""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
FORMAL_DIR = REPO_ROOT / "dv" / "formal"
FAULTS = FORMAL_DIR / "faults.csv"
SBY = os.environ.get("SBY", "sby")


@dataclass(frozen=True)
class Proof:
    name: str
    sby: str
    task: str
    known_issue: str = ""

    @property
    def limit(self):
        return sby_timeout(FORMAL_DIR / self.sby, self.task)


# The longest proofs start first. Each limit is the proof's sby timeout, and the runner
# allows a minute more for the tool flow but fails any result that comes after the limit. A
# proof with a known issue must keep failing, so a pass is reported as an error as well as
# a time-out.
PROOFS = [
    Proof("async_fifo_time", "async_fifo.sby", "time"),
    Proof("async_fifo", "async_fifo.sby", "order"),
    Proof("occ_pulses", "occ_pulses.sby", ""),
    Proof("lock", "lock.sby", ""),
    Proof("bridge_answer", "bridge.sby", "answer"),
    Proof("seq_exit", "seq.sby", "exit"),
    Proof("bridge_access", "bridge.sby", "access"),
    Proof("domain_clock", "domain.sby", "clock"),
    Proof("seq_response", "seq.sby", "response"),
    Proof("domain_points", "domain.sby", "points"),
    Proof("thr_counters", "throttle.sby", "counters"),
    Proof("thr_take", "throttle.sby", "take"),
    Proof("domain_scan", "domain.sby", "scan"),
    Proof("domain_scope", "domain.sby", "scope"),
    Proof("mbist_bus", "mbist_bus.sby", ""),
    Proof("regfile_answer", "answer.sby", ""),
    Proof("bridge_settle", "bridge.sby", "settle"),
    Proof("occ_gate", "occ_gate.sby", ""),
    Proof("mask_misr", "mask_misr.sby", ""),
    Proof("bridge_once", "bridge.sby", "once"),
    Proof("bira", "bira.sby", ""),
]


def sby_timeout(path, task):
    """Time limit in seconds of one task in an sby file's options."""
    section = ""
    found = None
    for line in path.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line.startswith("["):
            section = line
            continue
        if section != "[options]":
            continue
        match = re.fullmatch(r"(?:(\w+):\s*)?timeout\s+(\d+)", line)
        if match and match.group(1) in (None, task):
            found = int(match.group(2))
    if found is None:
        sys.exit(f"[formal] no timeout for task '{task}' in {path.name}")
    return found


def read_csv(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(lines))


def status_of(folder):
    """Final sby status of a run folder, or a reason why there is none."""
    for name in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR"):
        if (folder / name).exists():
            return name
    return "ERROR"


def run_proof(proof, sources, folder):
    """Run one proof on the sources in sources/dv/formal, return status and seconds."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.parent.mkdir(parents=True, exist_ok=True)
    command = [SBY, "-f", "-d", str(folder), proof.sby] + ([proof.task] if proof.task else [])
    started = time.monotonic()
    log_path = folder.parent / f"{folder.name}.log"
    with log_path.open("w") as log:
        process = subprocess.Popen(command, cwd=sources / "dv" / "formal", stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True,
                                   env=dict(os.environ, TMPDIR="/tmp"))
        try:
            process.wait(timeout=proof.limit + 60)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", time.monotonic() - started
    seconds = time.monotonic() - started
    if not folder.exists():
        return "ERROR", seconds
    return status_of(folder), seconds


def prove(proofs, root, jobs):
    print(f"[formal] {len(proofs)} proofs, {jobs} at a time, in {root}", flush=True)

    def one(proof):
        print(f"[formal] {proof.name} started, limit {proof.limit} s", flush=True)
        status, seconds = run_proof(proof, REPO_ROOT, root / proof.name)

        # Fail a result that came after the limit, because the runner allows a minute more
        if status in ("PASS", "FAIL") and seconds > proof.limit:
            status = "OVER LIMIT"
        print(f"[formal] {proof.name} {status} in {seconds:.0f} s of {proof.limit} s", flush=True)
        return proof, status, seconds

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(one, proofs))

    print(f"\n{'proof':16} {'result':16} {'time':>6} {'limit':>6}  note")
    failed = []
    for proof, status, seconds in results:
        expected = "FAIL" if proof.known_issue else "PASS"
        result = "known issue" if proof.known_issue and status == "FAIL" else status
        note = proof.known_issue
        if status != expected:
            failed.append(proof.name)
            if proof.known_issue and status == "PASS":
                result = "PASS, unexpected"

        # Flag a pass that leaves less than two thirds of its limit spare
        elif seconds > proof.limit / 3:
            note = note or "over a third of its limit"
        print(f"{proof.name:16} {result:16} {seconds:5.0f}s {proof.limit:5d}s  {note}")
    return failed


def failed_check(folder):
    """Source location of the first failed assertion in a run's log, or an empty string."""
    log_path = folder.parent / f"{folder.name}.log"
    found = re.search(r"failed assertion \S+ at (\S+)", log_path.read_text()) \
        if log_path.exists() else None
    return found.group(1) if found else ""


def apply_fault(row, folder):
    """Copy rtl and dv/formal into folder and change the row's line there."""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(REPO_ROOT / "rtl", folder / "rtl")
    shutil.copytree(FORMAL_DIR, folder / "dv" / "formal",
                    ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    target = folder / row["file"]
    text = target.read_text()
    if text.count(row["old"]) != 1:
        return False
    target.write_text(text.replace(row["old"], row["new"]))
    return True


def faults(rows, root, jobs):
    by_name = {proof.name: proof for proof in PROOFS}
    print(f"[formal] {len(rows)} faults, {jobs} at a time, in {root}", flush=True)

    def one(row):
        proof = by_name[row["proof"]]
        folder = root / row["id"]
        if not apply_fault(row, folder):
            print(f"[formal] {row['id']} line not found once in {row['file']}", flush=True)
            return row, "line gone", 0.0, ""
        print(f"[formal] {row['id']} on {row['file']} against {proof.name}", flush=True)
        status, seconds = run_proof(proof, folder, folder / "run")
        where = failed_check(folder / "run")
        print(f"[formal] {row['id']} {status} in {seconds:.0f} s of {proof.limit} s {where}",
              flush=True)
        return row, status, seconds, where

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(one, rows))

    print(f"\n{'fault':6} {'proof':16} {'result':9} {'time':>6}  failed assertion")
    for row, status, seconds, where in results:
        print(f"{row['id']:6} {row['proof']:16} {status:9} {seconds:5.0f}s  {where}")

    # A fault counts only when its proof finds a counterexample
    return [row["id"] for row, status, _, _ in results if status != "FAIL"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="proofs to run, all by default")
    parser.add_argument("--faults", action="store_true",
                        help="apply each row of faults.csv to a copy and expect its proof to fail")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    if shutil.which(SBY) is None:
        sys.exit(f"[formal] {SBY} not found")
    root = Path(os.environ.get("BDF_BUILD_DIR", REPO_ROOT / "build")).resolve() / "formal"
    started = time.monotonic()

    if args.faults:
        rows = read_csv(FAULTS)
        if args.names:
            rows = [row for row in rows if row["proof"] in args.names or row["id"] in args.names]
        if not rows:
            sys.exit("[formal] no faults selected")
        failed = faults(rows, root / "faults", args.jobs)
        print(f"\n[formal] {len(rows) - len(failed)} of {len(rows)} faults caught, "
              f"{time.monotonic() - started:.0f} s")
    else:
        proofs = [proof for proof in PROOFS if not args.names or proof.name in args.names]
        unknown = set(args.names) - {proof.name for proof in PROOFS}
        if unknown or not proofs:
            sys.exit(f"[formal] unknown proofs: {', '.join(sorted(unknown))}")
        failed = prove(proofs, root, args.jobs)
        print(f"\n[formal] {len(proofs) - len(failed)} of {len(proofs)} as expected, "
              f"{sum(1 for proof in proofs if proof.known_issue)} of them known issues, "
              f"{time.monotonic() - started:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
