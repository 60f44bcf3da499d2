# Run of one domain test runs

import pytest

from dv.common.runner import run_build, verilator_seed_for
from dv.top.builds import BUILDS, TOPLEVEL

TEST_MODULE = "dv.top.domain_tests"

# Each group runs its tests in one simulation from a cold reset. Groups of one build
# share a pytest worker, so the build is compiled once. The reference CUT groups come
# first because their model takes longest to compile.
GROUPS = {
    "reference_runs": ("reference_cut", ["DomainRunTest"]),
    "reference_sync_exit": ("reference_cut", ["SyncExitTest"]),
    "reference_points": ("reference_cut", ["DomainPointsTest"]),
    "eight_domains": ("eight_domains", ["DomainPeriodTest"]),
    "small_runs": ("small", ["DomainRunTest"]),
    "small_retry": ("small", ["HandshakeRetryTest", "ChipRetryTest", "ChipHeldAnswerRetryTest"]),
    "small_abort": ("small", ["DomainAbortTest"]),
    "small_cold_reset": ("small", ["DomainColdResetTest"]),
    "small_tap": ("small", ["DomainTapResetTest"]),
    "small_refusals": ("small", ["DomainRefusalTest", "DomainTrafficTest"]),
    "small_bridge_retry": ("small", ["BridgeRetryTest"]),
    "small_entry_abort": ("small", ["EntryAbortTest"]),
    "small_entry_tap": ("small", ["EntryTapResetTest"]),
    "small_states": ("small", ["DomainStatusTest"]),
    "small_stream": ("small", ["DomainStreamTest", "DomainStreamRefusalTest"]),
    "two_cells": ("two_cells", ["DomainRunTest"]),
    "large_domains": ("large_domains", ["DomainLengthTest"]),
    "large_runs": ("large", ["DomainLargeRunTest"]),
}

# Groups that run in make regress only, because they need a build of their own that takes
# long to compile
REGRESS_GROUPS = {"large_domains", "large_runs", "small_bridge_retry"}

# Tests that fail against the design, with the reason, kept as strict expected failures
KNOWN_FAILURES = {}


_cache = {}


def group_results(group):
    if group in _cache:
        return _cache[group]
    build_name, tests = GROUPS[group]
    results, outcome = run_build(f"[test_domain] {group}:", TOPLEVEL, TEST_MODULE,
                                 BUILDS[build_name], tests, plusargs=[f"+bdf_group={group}"],
                                 verilator_seed=verilator_seed_for(TEST_MODULE, group),
                                 run_name=group)
    _cache[group] = (results, outcome)
    return _cache[group]


def cases():
    for group, (build_name, tests) in GROUPS.items():
        for name in tests:
            marks = [pytest.mark.xdist_group(f"domain_{build_name}")]
            if group in REGRESS_GROUPS:
                marks.append(pytest.mark.regress)
            reason = KNOWN_FAILURES.get((group, name))
            if reason:
                marks.append(pytest.mark.xfail(strict=True, reason=reason))
            yield pytest.param(group, name, id=f"{group}-{name}", marks=marks)


@pytest.mark.parametrize("group,name", list(cases()))
def test_domain(group, name):
    results, outcome = group_results(group)
    assert name in results, f"{name} has no result, the simulation {outcome}"
    assert results[name] is None, f"{name}: {results[name]}"
