# Diagnostic re-run test runs

import pytest

from dv.common.runner import run_build
from dv.top.builds import BUILDS, TOPLEVEL

TEST_MODULE = "dv.top.rerun_tests"

# Each build is compiled once and each group runs its tests in one simulation, so the
# tests of a group stay on one pytest worker. The tests that use the TAP bridge run on
# their own, because a failed bound assertion stops the whole simulation.
GROUPS = {
    "rerun_small": ("rerun_small", ["RerunDivTest", "RerunResetTest", "RerunConfigErrorTest"]),
    "rerun_small_diagnosis": ("rerun_small", ["RerunDiagnosisTest"]),
    "rerun_small_abort": ("rerun_small", ["RerunAbortTest"]),
    "rerun_large": ("rerun_large", ["RerunSweepTest", "RerunFillTest"]),
    "rerun_two_cells": ("rerun_two_cells", ["RerunSweepTest"]),
    "rerun_odd_groups": ("rerun_odd_groups", ["RerunSweepTest", "RerunFillTest"]),
}

# Groups that run in make regress only
REGRESS_GROUPS = ("rerun_large", "rerun_odd_groups")

# Tests that fail against the design, with the reason, kept as strict expected failures
KNOWN_FAILURES = {}


_cache = {}


def group_results(group):
    if group in _cache:
        return _cache[group]
    build_name, tests = GROUPS[group]
    results, outcome = run_build(f"[test_rerun] {group}:", TOPLEVEL, TEST_MODULE,
                                 BUILDS[build_name], tests)
    _cache[group] = (results, outcome)
    return _cache[group]


def cases():
    for group, (_, tests) in GROUPS.items():
        for name in tests:
            marks = [pytest.mark.xdist_group(group)]
            if group in REGRESS_GROUPS:
                marks.append(pytest.mark.regress)
            reason = KNOWN_FAILURES.get((group, name))
            if reason:
                marks.append(pytest.mark.xfail(strict=True, reason=reason))
            yield pytest.param(group, name, id=f"{group}-{name}", marks=marks)


@pytest.mark.parametrize("group,name", list(cases()))
def test_rerun(group, name):
    results, outcome = group_results(group)
    assert name in results, f"{name} has no result, the simulation {outcome}"
    assert results[name] is None, f"{name}: {results[name]}"
