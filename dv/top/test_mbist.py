# Memory BIST test runs

import pytest

from dv.common.runner import run_build, verilator_seed_for
from dv.top.builds import BUILDS, TOPLEVEL

TEST_MODULE = "dv.top.mbist_tests"

# Tests of one build share its Verilator model and run one after another in one
# simulation. Every group starts from a cold reset.
GROUPS = {
    "small_key_on": ("small", ["KeyOnRunTest"]),
    "small_repair": ("small", ["RepairCasesTest", "ReviewMapTest"]),
    "small_repair_load": ("small", ["RepairLoadTest", "RepairKeptTest"]),
    "small_chain": ("small", ["StoppedDomainTest"]),
    "small_pass_length": ("small", ["PassLengthTest", "FailEveryCycleTest"]),
    "small_abort": ("small", ["MemoryAbortTest", "MemoryResetTest"]),
    "small_tap": ("small", ["MemoryLockTest", "MemoryTapTest"]),
    "small_faults": ("small", ["FaultClassTest"]),
    "small_config": ("small", ["MemoryConfigTest"]),
    "small_pipe2_pass_length": ("small_pipe2", ["PassLengthTest"]),
    "two_cells": ("two_cells", ["MemorySmokeTest"]),
    "long_chains": ("long_chains", ["MemorySmokeTest"]),
    "wide": ("wide", ["MemorySmokeTest"]),
    "narrow_ring": ("narrow_ring", ["MemorySmokeTest"]),
    "middle": ("middle", ["MemorySmokeTest"]),
    "rerun_odd_groups": ("rerun_odd_groups", ["MemorySmokeTest"]),
}

# Groups that fail on the present RTL, with the reason
KNOWN_FAILURES = {}


def run_group(name):
    build_name, tests = GROUPS[name]
    results, outcome = run_build(
        f"[test_mbist] {name}:", TOPLEVEL, TEST_MODULE, BUILDS[build_name], tests,
        plusargs=[f"+bdf_group={name}"], verilator_seed=verilator_seed_for(TEST_MODULE, name),
        run_name=name)
    failures = [f"{test}: {results.get(test) or 'no result'}" for test in tests
                if results.get(test) is not None or test not in results]
    assert outcome == "passed" and not failures, \
        f"{name}: " + ("; ".join(failures) or f"simulation {outcome}")


@pytest.mark.parametrize("group", [
    pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=KNOWN_FAILURES[name]))
    if name in KNOWN_FAILURES else name for name in GROUPS])
def test_mbist(group):
    run_group(group)
