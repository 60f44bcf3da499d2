# Memory BIST test runs

import pytest

from dv.top.groups import check_group, group_params

TEST_MODULE = "dv.top.mbist_tests"

# Tests of one build share its Verilator model and run one after another in one
# simulation. Every group starts from a cold reset. The large memory table's group comes
# first, because it is the longest. It runs on the rerun_large build, which has the large
# build's memories, so it shares the model of the rerun_large group of test_rerun.py.
GROUPS = {
    "large_repair": ("rerun_large", ["LargeRepairTest"]),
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

# Groups that run in make regress only. The large memory table takes about 17 minutes of
# CPU time, and the small and sweep builds reach every line and cover point that it does.
REGRESS_GROUPS = ("large_repair", "small_pipe2_pass_length", "long_chains", "wide",
                  "narrow_ring", "middle", "rerun_odd_groups")

# Groups that fail on the present RTL, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("group", group_params(GROUPS, KNOWN_FAILURES, REGRESS_GROUPS))
def test_mbist(group):
    check_group("test_mbist", TEST_MODULE, GROUPS, group)
