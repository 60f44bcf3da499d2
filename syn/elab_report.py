#!/usr/bin/env python3
"""Elaboration log check"""

import re
import sys
from pathlib import Path

ALLOWED_LATCH = re.compile(r"^bdf_lbist_top/(\S+\.)?cg_enable_lat\$dlatch$")
WARNING = re.compile(r"^Warning:|: warning:", re.IGNORECASE)
REQUIRED_LINES = (
    "Found and reported 0 problems.",
    "Found 0 SCCs.",
    "ELAB-CHECKS-PASSED",
    "End of script.",
)


def check_log(lines):
    problems = []

    # Treat every warning as fatal
    for line in lines:
        if WARNING.search(line):
            problems.append(f"warning: {line.strip()}")

    # Compare latch names with the clock gate pattern
    try:
        begin = lines.index("ELAB-LATCHES-BEGIN")
        end = lines.index("ELAB-LATCHES-END", begin)
    except ValueError:
        problems.append("latch list missing from log")
        latches = []
    else:
        latches = [line.strip() for line in lines[begin + 1 : end] if line.strip()]
        for name in latches:
            if not ALLOWED_LATCH.match(name):
                problems.append(f"unintended latch: {name}")
        if not latches:
            problems.append("no clock gate latch found, so the latch check saw nothing")

    # Require each closing line of the script
    for required in REQUIRED_LINES:
        if not any(line.startswith(required) for line in lines):
            problems.append(f"line missing from log: {required}")

    return latches, problems


def main(argv):
    if len(argv) != 2:
        print("usage: elab_report.py LOG", file=sys.stderr)
        return 2
    log_path = Path(argv[1])
    if not log_path.is_file():
        print(f"elab: {log_path} not found", file=sys.stderr)
        return 1

    latches, problems = check_log(log_path.read_text().splitlines())
    for problem in problems:
        print(f"elab: {log_path.name}: {problem}", file=sys.stderr)
    if problems:
        return 1
    print(f"elab: {log_path.name}: {len(latches)} clock gate latches, no other latch, "
          "no undriven or multiply driven net, no loop, no initial value")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
