# Top-level test runs

import json
import os
from concurrent.futures import Future, ThreadPoolExecutor

import pytest

from dv.common.runner import build_root, run_build, verilator_seed_for
from dv.top.builds import BUILDS, TOPLEVEL

TEST_MODULE = "dv.top.top_tests"

# Tests of one build share its Verilator model and run one after another. The large
# build comes first because it takes longest, and the reference build follows because
# its CUT takes longer to compile than the small builds.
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


def run_group(name):
    build_name, tests = GROUPS[name]
    results, outcome = run_build(
        f"[test_top] {name}:", TOPLEVEL, TEST_MODULE, BUILDS[build_name], tests,
        plusargs=[f"+bdf_group={name}"],
        verilator_seed=GROUP_SEEDS.get(name) or verilator_seed_for(TEST_MODULE, name),
    )
    if outcome != "passed":
        failures = [f"{test}: {results[test]}" for test in tests if results.get(test)]
        raise AssertionError(f"{name}: " + ("; ".join(failures) or f"simulation {outcome}"))
    return results


class GroupPool:
    """Runs the groups of each build in order, with the builds in parallel."""

    def __init__(self, names):
        self.futures = {name: Future() for name in names}
        by_build = {}
        for name in GROUPS:
            if name in self.futures:
                by_build.setdefault(GROUPS[name][0], []).append(name)
        workers = max(1, min(len(by_build), int(os.environ.get("BDF_TOP_JOBS", 6))))
        self.executor = ThreadPoolExecutor(max_workers=workers)
        for group_names in by_build.values():
            self.executor.submit(self.run_build, group_names)

    def run_build(self, group_names):
        for name in group_names:
            try:
                self.futures[name].set_result(run_group(name))
            except BaseException as error:
                self.futures[name].set_exception(error)

    def result(self, name):
        return self.futures[name].result()


@pytest.fixture(scope="session")
def group_pool(request):
    selected = [item.callspec.params["group"] for item in request.session.items
                if item.originalname == "test_top" and hasattr(item, "callspec")]
    if any(item.originalname == "test_initial_state_follows_seed" for item in request.session.items):
        selected += [name for name in INITIAL_STATE_GROUPS if name not in selected]
    pool = GroupPool(selected)
    yield pool
    pool.executor.shutdown(wait=True)


# Groups that fail on the present RTL, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("group", [
    pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=KNOWN_FAILURES[name]))
    if name in KNOWN_FAILURES else name for name in GROUPS])
def test_top(group, group_pool):
    group_pool.result(group)


def test_initial_state_follows_seed(group_pool):
    """Unwritten golden words differ between two seeds and repeat under one seed."""
    words = {}
    for name in INITIAL_STATE_GROUPS:
        group_pool.result(name)
        path = build_root() / "top" / "initial_state" / f"{name}.json"
        words[name] = json.loads(path.read_text())
        print(f"[test_top] {name}, Verilator seed {GROUP_SEEDS[name]}: "
              f"{[hex(word) for word in words[name]]}", flush=True)
    first, second, again = (words[name] for name in INITIAL_STATE_GROUPS)
    assert first == again, f"seed {GROUP_SEEDS[INITIAL_STATE_GROUPS[0]]} gave {first} and then {again}"
    assert first != second, f"seeds {GROUP_SEEDS[INITIAL_STATE_GROUPS[0]]} and " \
        f"{GROUP_SEEDS[INITIAL_STATE_GROUPS[1]]} gave the same initial words {first}"
