# Top-level test runs

import json

import pytest

from dv.common.runner import build_root, run_build, verilator_seed_for
from dv.top.builds import BUILDS, TOPLEVEL

TEST_MODULE = "dv.top.top_tests"

# Groups of one build share its Verilator model, and each group runs its tests in one
# simulation. The large build comes first because it takes longest, and the reference
# builds follow because their CUT takes longer to compile than the small builds.
GROUPS = {
    "large": ("large", ["BuildSmokeTest", "LongRunTest"]),
    "reference_topup": ("reference", ["TopUpTest"]),
    "reference_x": ("reference_x", ["FourStateTest", "UnmaskedXTest"]),
    "reference_long": ("reference_cut", ["LongRunTest"]),
    "small_registers": ("small", ["RegisterAccessTest", "RegisterLockTest"]),
    "small_apb_reset": ("small", ["ApbResetTest"]),
    "small_runs": ("small", ["BistRunTest", "FillStreamTest", "ReseedCheckpointTest",
                             "StaticMaskTest"]),
    "small_timing": ("small", ["TimingTest"]),
    "small_abort": ("small", ["AbortTest", "TimeoutTest", "ConfigErrorTest"]),
    "small_reset": ("small", ["HandshakeTest", "MidSessionResetTest"]),
    "small_abort_tail": ("small", ["AbortTailTest"]),
    "small_topup": ("small", ["TopUpTest"]),
    "small_second_seed": ("small", ["RegisterAccessTest", "BistRunTest", "MidSessionResetTest"]),
    "small_initial_first": ("small", ["InitialStateTest"]),
    "small_initial_second": ("small", ["InitialStateTest"]),
    "small_initial_first_again": ("small", ["InitialStateTest"]),
    "small_cpu": ("small_cpu", ["CpuInCutTest"]),
    "unequal": ("unequal", ["BuildSmokeTest"]),
    "unequal_masking": ("unequal", ["DynamicMaskTest"]),
    "unequal_topup": ("unequal", ["TopUpTest"]),
    "two_cells": ("two_cells", ["BuildSmokeTest"]),
    "long_chains": ("long_chains", ["BuildSmokeTest"]),
    "wide": ("wide", ["BuildSmokeTest"]),
    "wide_timing": ("wide", ["TimingTest"]),
    "eight_domains_timing": ("eight_domains", ["TimingTest"]),
    "narrow_ring": ("narrow_ring", ["BuildSmokeTest"]),
    "middle": ("middle", ["BuildSmokeTest"]),
}

# Groups that run under a Verilator initial-state seed of their own, rather than the one
# derived from the group's name
GROUP_SEEDS = {
    "small_second_seed": 2,
    "small_initial_first": 11,
    "small_initial_second": 12,
    "small_initial_first_again": 11,
}
INITIAL_STATE_GROUPS = ("small_initial_first", "small_initial_second", "small_initial_first_again")


_cache = {}


def run_group(name):
    """Run one group once in a pytest process and keep its results."""
    if name in _cache:
        return _cache[name]
    build_name, tests = GROUPS[name]
    results, outcome = run_build(
        f"[test_top] {name}:", TOPLEVEL, TEST_MODULE, BUILDS[build_name], tests,
        plusargs=[f"+bdf_group={name}"],
        verilator_seed=GROUP_SEEDS.get(name) or verilator_seed_for(TEST_MODULE, name),
        run_name=name,
    )
    _cache[name] = (results, outcome)
    return _cache[name]


def check_group(name):
    _, tests = GROUPS[name]
    results, outcome = run_group(name)
    if outcome != "passed":
        failures = [f"{test}: {results[test]}" for test in tests if results.get(test)]
        raise AssertionError(f"{name}: " + ("; ".join(failures) or f"simulation {outcome}"))


def marks_of(name):
    """Keep the initial state groups on the worker that compares them."""
    marks = [pytest.mark.regress] if name in REGRESS_GROUPS else []
    if name in INITIAL_STATE_GROUPS:
        marks.append(pytest.mark.xdist_group("top_initial_state"))
    if name in KNOWN_FAILURES:
        marks.append(pytest.mark.xfail(strict=True, reason=KNOWN_FAILURES[name]))
    return marks


# Groups that run in make regress only. The sweep builds other than two_cells compile for
# 3 to 20 CPU minutes each, and the unit benches and the small build reach their lines.
REGRESS_GROUPS = ("large", "reference_long", "small_second_seed", "wide", "wide_timing",
                  "middle", "narrow_ring", "long_chains")

# Groups that fail on the present RTL, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("group", [pytest.param(name, marks=marks_of(name)) for name in GROUPS])
def test_top(group):
    check_group(group)


@pytest.mark.xdist_group("top_initial_state")
def test_initial_state_follows_seed():
    """Unwritten golden words differ between two seeds and repeat under one seed."""
    words = {}
    for name in INITIAL_STATE_GROUPS:
        check_group(name)
        path = build_root() / "top" / "initial_state" / f"{name}.json"
        words[name] = json.loads(path.read_text())
        print(f"[test_top] {name}, Verilator seed {GROUP_SEEDS[name]}: "
              f"{[hex(word) for word in words[name]]}", flush=True)
    first, second, again = (words[name] for name in INITIAL_STATE_GROUPS)
    assert first == again, f"seed {GROUP_SEEDS[INITIAL_STATE_GROUPS[0]]} gave {first} and then {again}"
    assert first != second, f"seeds {GROUP_SEEDS[INITIAL_STATE_GROUPS[0]]} and " \
        f"{GROUP_SEEDS[INITIAL_STATE_GROUPS[1]]} gave the same initial words {first}"
