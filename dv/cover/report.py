#!/usr/bin/env python3
"""Coverage report"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
if str(REPO_ROOT) not in sys.path:
    sys.path.insert(0, str(REPO_ROOT))

from dv.common.runner import build_root, run_name_of  # noqa: E402
from dv.top import (  # noqa: E402
    test_domain, test_jtag, test_mbist, test_mbist_resets, test_rerun, test_stream, test_throttle,
    test_top, test_twin)
from dv.top.builds import BUILDS, STREAM_BUILDS, STREAM_TOPLEVEL, TOPLEVEL  # noqa: E402

TARGET_PERCENT = 90.0
EXCLUSIONS = REPO_ROOT / "dv" / "cover" / "exclusions"
COVER_POINTS = REPO_ROOT / "dv" / "cover" / "cover_points"

# Unit bench test files, leaving out the tests of a bench's Python reference, which simulate
# nothing and so write no coverage data
UNIT_TESTS = sorted(path for path in (REPO_ROOT / "dv" / "units").glob("*/test_*.py")
                    if "run_cocotb(" in path.read_text())
HEADER = "# SystemC::Coverage-3"
CODE_TYPES = ("line", "branch")
KIND_NAMES = {"line": "lines", "branch": "branches"}

# Top-level builds of the small file list, which the small figure merges
SMALL_BUILDS = ("small", "small_cpu", "unequal", "rerun_small", "small_pipe2", "stream_small",
                "stream_small8")

# Instance names of the bound cover modules and checkers
CHECKER_INSTANCE = re.compile(r"u_\w+_(?:cover|checker)")

# Figures held to the target, the others are printed for information
TARGET_SETS = ("small", "all")


def data_root():
    return build_root() / "coverage"


def top_file(module, build_name, run_name, toplevel=TOPLEVEL):
    return data_root() / module / f"{toplevel}_{build_name}" / f"{run_name}.dat"


def ci_groups(suite):
    """Groups of a test module that make test runs, leaving out the regress groups."""
    return {group: entry for group, entry in suite.GROUPS.items()
            if group not in getattr(suite, "REGRESS_GROUPS", ())}


def expected_runs():
    """Data files that the top-level runs of make test must have written, by build."""
    runs = {}
    for group, (build_name, _) in ci_groups(test_top).items():
        # Skip the four-state builds, because Icarus writes no coverage data
        if BUILDS[build_name].simulator != "verilator":
            continue
        runs.setdefault(build_name, []).append(top_file("top_tests", build_name, group))
    runs.setdefault(test_jtag.BUILD_NAME, []).append(
        top_file("jtag_tests", test_jtag.BUILD_NAME, run_name_of(test_jtag.TESTS)))
    for build_name, tests in ci_groups(test_rerun).values():
        runs.setdefault(build_name, []).append(
            top_file("rerun_tests", build_name, run_name_of(tests)))
    for suite in (test_mbist, test_mbist_resets, test_throttle):
        module = suite.TEST_MODULE.rsplit(".", 1)[-1]
        for group, (build_name, _) in ci_groups(suite).items():
            runs.setdefault(build_name, []).append(top_file(module, build_name, group))

    # Add the runs of one domain and the mission twin groups
    for suite in (test_domain, test_twin):
        module = suite.TEST_MODULE.rsplit(".", 1)[-1]
        for group, (build_name, _) in ci_groups(suite).items():
            runs.setdefault(build_name, []).append(top_file(module, build_name, group))

    # Add the two-die stream groups, which run on a bench of their own
    module = test_stream.TEST_MODULE.rsplit(".", 1)[-1]
    for group, (build_name, _) in ci_groups(test_stream).items():
        if STREAM_BUILDS[build_name].simulator != "verilator":
            continue
        runs.setdefault(build_name, []).append(
            top_file(module, build_name, group, toplevel=STREAM_TOPLEVEL))
    return runs


def unit_runs():
    """Data files of the unit benches, at least one per test file."""
    found, missing = [], []
    for test in UNIT_TESTS:
        files = sorted((data_root() / test.stem).glob("*/*.dat"))
        if files:
            found += files
        else:
            missing.append(f"{test.relative_to(REPO_ROOT)} wrote no coverage data")
    return found, missing


def newest_source():
    sources = [path for path in (REPO_ROOT / "rtl").rglob("*") if path.is_file()]
    return max(path.stat().st_mtime for path in sources)


def collect():
    """Coverage data files by set, and the problems found with them."""
    problems = []
    newest = newest_source()
    sets = {}
    for build_name, files in expected_runs().items():
        for path in files:
            if not path.is_file():
                problems.append(f"missing {path.relative_to(build_root())}")
            elif path.stat().st_mtime < newest:
                problems.append(f"older than the RTL: {path.relative_to(build_root())}")
            set_name = "small" if build_name in SMALL_BUILDS else build_name
            sets.setdefault(set_name, []).append(path)
    units, missing = unit_runs()
    problems += missing
    problems += [f"older than the RTL: {path.relative_to(build_root())}"
                 for path in units if path.stat().st_mtime < newest]
    sets["units"] = units
    sets["small"] = sets["small"] + units
    sets["all"] = sorted({path for files in sets.values() for path in files})
    return sets, problems


def merge(name, files):
    """Merge data files with verilator_coverage into one file of the set."""
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise SystemExit("[coverage] error: verilator_coverage is not on PATH")
    merged = data_root() / "merged" / f"{name}.dat"
    merged.parent.mkdir(parents=True, exist_ok=True)
    merged.unlink(missing_ok=True)
    existing = [str(path) for path in files if path.is_file()]
    if not existing:
        return None
    result = subprocess.run([tool, "--write", str(merged)] + existing,
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        raise SystemExit(f"[coverage] error: verilator_coverage failed on the {name} set:\n"
                         f"{result.stdout}{result.stderr}")
    return merged


def read_points(path):
    """Points of a data file as (fields, count)."""
    points = []
    lines = path.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        raise SystemExit(f"[coverage] error: {path} does not start with '{HEADER}'")
    for number, line in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '([^']*)' (\d+)", line)
        if not match:
            raise SystemExit(f"[coverage] error: {path}:{number}: unparsed line {line[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise SystemExit(f"[coverage] error: {path}:{number}: unparsed field {item!r}")
            fields[key] = value
        if not {"f", "l", "t", "o", "h"} <= fields.keys():
            raise SystemExit(f"[coverage] error: {path}:{number}: point without its fields")
        points.append((fields, int(match.group(2))))
    return points


def source_path(name):
    """Repository path of a source file, or None for a file outside the repository."""
    path = Path(name)
    try:
        return path.resolve().relative_to(REPO_ROOT).as_posix()
    except ValueError:
        position = name.rfind("/rtl/")
        return name[position + 1:] if position >= 0 else None


def in_scope(path):
    return path is not None and path.startswith("rtl/") and not path.startswith("rtl/sva/")


def read_exclusions():
    """(file, source text, reason) of every exclusion entry."""
    entries = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not all(parts):
            raise SystemExit(f"[coverage] error: {EXCLUSIONS.name}:{number}: expected "
                             "'file | source text | reason'")
        entries.append(tuple(parts))
    return entries


class SourceLines:
    def __init__(self):
        self.cache = {}

    def text(self, path, line):
        if path not in self.cache:
            self.cache[path] = (REPO_ROOT / path).read_text().splitlines()
        lines = self.cache[path]
        return lines[line - 1].split("//", 1)[0].strip() if 0 < line <= len(lines) else ""

    def count(self, path):
        self.text(path, 1)
        return len(self.cache[path])


def excluded_lines(exclusions, sources):
    """Source lines of each exclusion entry.

    An entry names a line by its text. A line that opens a function stands for the whole
    function, and the text * for the whole file.
    """
    covered = []
    for file, source, _ in exclusions:
        if not (REPO_ROOT / file).is_file():
            raise SystemExit(f"[coverage] error: exclusion names a missing file {file}")
        lines = [sources.text(file, number) for number in range(1, sources.count(file) + 1)]
        chosen = set()
        for number, text in enumerate(lines, start=1):
            if source == "*" or text == source:
                chosen.add(number)
                if source.startswith("function"):
                    end = number
                    while end < len(lines) and lines[end - 1] != "endfunction":
                        end += 1
                    chosen.update(range(number, end + 1))
        covered.append(chosen)
    return covered


def code_points(points, exclusions, sources, used):
    """Line and branch points of the RTL, merged over instances, as key to hit."""
    lines = excluded_lines(exclusions, sources)
    merged = {}
    for fields, count in points:
        path = source_path(fields["f"])
        if fields["t"] not in CODE_TYPES or not in_scope(path):
            continue
        line = int(fields["l"])
        excluded = [index for index, (file, _, _) in enumerate(exclusions)
                    if file == path and line in lines[index]]
        if excluded:
            used.update(excluded)
            continue
        key = (path, line, int(fields.get("n", 0)), fields["t"], fields["o"])
        merged[key] = merged.get(key, False) or count > 0
    return merged


def cover_name(hierarchy):
    """Cover point name from the innermost cover or checker instance down.

    A bench that binds or instantiates the same checker gives the same name, so the hits
    of every bench add up under one name. A point outside such an instance keeps its full
    path, so it fails as not listed.
    """
    name = hierarchy.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    parts = name.split(".")
    for index in range(len(parts) - 2, -1, -1):
        if CHECKER_INSTANCE.fullmatch(parts[index]):
            return ".".join(parts[index:])
    return name


def cover_points(points):
    hits = {}
    for fields, count in points:
        if fields["t"] == "user":
            name = cover_name(fields["h"])
            hits[name] = hits.get(name, 0) + count
    return hits


def unknown_types(points):
    return sorted({fields["t"] for fields, _ in points} - set(CODE_TYPES) - {"user"})


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def print_files(name, merged):
    """Print the line and branch figures of each source file of a set."""
    by_file = {}
    for (path, _, _, kind, _), hit in merged.items():
        figures = by_file.setdefault(path, {kind: [0, 0] for kind in CODE_TYPES})
        figures[kind][0] += int(hit)
        figures[kind][1] += 1
    for path in sorted(by_file):
        cells = ", ".join(f"{KIND_NAMES[kind]} {percent(hit, total):.1f}% ({hit} of {total})"
                          for kind, (hit, total) in by_file[path].items())
        print(f"[coverage] {name:12s} {path}: {cells}", flush=True)


def report_set(name, files, exclusions, sources, used, per_file=False):
    """Print the figures of one set and return its failures and its points."""
    failures = []
    files = [path for path in files if path.is_file()]
    merged_file = merge(name, files)
    if merged_file is None:
        print(f"[coverage] {name:12s} no data", flush=True)
        return [f"{name}: no coverage data"], []
    points = read_points(merged_file)
    for kind in unknown_types(points):
        failures.append(f"{name}: unexpected coverage type {kind}")
    merged = code_points(points, exclusions, sources, used)
    figures = []
    for kind in CODE_TYPES:
        values = [hit for key, hit in merged.items() if key[3] == kind]
        figures.append((kind, sum(values), len(values)))
    target = name in TARGET_SETS
    cells = ", ".join(f"{KIND_NAMES[kind]} {percent(hit, total):.1f}% ({hit} of {total})"
                      for kind, hit, total in figures)
    verdict = ""
    if target:
        low = [kind for kind, hit, total in figures if not total or
               percent(hit, total) < TARGET_PERCENT]
        verdict = f", target {TARGET_PERCENT:g}%: " + ("fail" if low else "pass")
        failures += [f"{name}: {kind} coverage under {TARGET_PERCENT:g}%" for kind in low]
    print(f"[coverage] {name:12s} {len(files):3d} runs, {cells}{verdict}", flush=True)
    if per_file:
        print_files(name, merged)

    # List the missed points of the set
    missed = sorted(key for key, hit in merged.items() if not hit)
    listing = data_root() / "missed" / f"{name}.txt"
    listing.parent.mkdir(parents=True, exist_ok=True)
    listing.write_text("".join(f"{path}:{line} {kind} {comment}: {sources.text(path, line)}\n"
                               for path, line, _, kind, comment in missed))
    return failures, points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check-data", action="store_true",
                        help="only check that every run wrote fresh coverage data")
    parser.add_argument("--per-file", action="store_true",
                        help="also print the figures of every source file of the all set")
    args = parser.parse_args()

    sets, problems = collect()
    if args.check_data:
        for problem in problems:
            print(f"[coverage] {problem}", flush=True)
        print(f"[coverage] data {'incomplete' if problems else 'complete'} in {data_root()}",
              flush=True)
        return 1 if problems else 0

    failures = list(problems)
    for problem in problems:
        print(f"[coverage] error: {problem}", flush=True)

    # Check every data file, because verilator_coverage skips a line it cannot read
    present = [path for path in sets["all"] if path.is_file()]
    for path in present:
        read_points(path)
    print(f"[coverage] read {len(present)} data files", flush=True)

    # Line and branch figures per set
    exclusions = read_exclusions()
    sources = SourceLines()
    used = set()
    order = ["small", "units"] + sorted(set(sets) - {"small", "units", "all"}) + ["all"]
    points_all = []
    for name in order:
        set_failures, points = report_set(name, sets[name], exclusions, sources, used,
                                          per_file=args.per_file and name == "all")
        failures += set_failures
        if name == "all":
            points_all = points
    for index, (file, source, _) in enumerate(exclusions):
        if index not in used:
            failures.append(f"exclusion matches no point: {file} | {source}")
    print(f"[coverage] {len(exclusions)} exclusions in {EXCLUSIONS.relative_to(REPO_ROOT)}, "
          f"missed points listed in {data_root() / 'missed'}", flush=True)

    # Cover points over every run
    listed = [line.split("#", 1)[0].strip() for line in COVER_POINTS.read_text().splitlines()]
    listed = [name for name in listed if name]
    hits = cover_points(points_all)
    for name in listed:
        if name not in hits:
            print(f"[coverage] cover {name}: not in the data", flush=True)
            failures.append(f"cover point {name} is not in the data")
        elif hits[name] == 0:
            print(f"[coverage] cover {name}: missed", flush=True)
            failures.append(f"cover point {name} missed")
        else:
            print(f"[coverage] cover {name}: {hits[name]} hits", flush=True)
    for name in sorted(set(hits) - set(listed)):
        print(f"[coverage] cover {name}: not listed in {COVER_POINTS.name}", flush=True)
        failures.append(f"cover point {name} is not listed")
    hit_count = sum(1 for name in listed if hits.get(name, 0) > 0)
    print(f"[coverage] cover points: {hit_count} of {len(listed)} hit", flush=True)

    for failure in failures:
        print(f"[coverage] FAIL {failure}", flush=True)
    print(f"[coverage] {'failed' if failures else 'passed'}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
