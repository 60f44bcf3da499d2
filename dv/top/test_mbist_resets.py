# Memory BIST abort, reset, lock and check runs

import pytest

from dv.common.runner import run_build, verilator_seed_for
from dv.top.builds import BUILDS, TOPLEVEL

TEST_MODULE = "dv.top.mbist_reset_tests"

# One simulation per group, each from a cold reset, all on the small build
GROUPS = {
    "key_abort": ("small", ["KeyAbortTest"]),
    "tap_key_abort": ("small", ["TapKeyAbortTest"]),
    "timeout": ("small", ["TimeoutAbortTest"]),
    "cold_reset": ("small", ["ColdResetTest"]),
    "tap_reset": ("small", ["TapResetAbortTest"]),
    "lock": ("small", ["LockedWriteTest"]),
    "tap_windows": ("small", ["TapWindowTest"]),
    "check_order": ("small", ["CheckOrderTest"]),
}

# Groups that fail on the present RTL, with the reason
KNOWN_FAILURES = {}


def run_group(name):
    build_name, tests = GROUPS[name]
    results, outcome = run_build(
        f"[test_mbist_resets] {name}:", TOPLEVEL, TEST_MODULE, BUILDS[build_name], tests,
        plusargs=[f"+bdf_group={name}"], verilator_seed=verilator_seed_for(TEST_MODULE, name),
        run_name=name)
    failures = [f"{test}: {results.get(test) or 'no result'}" for test in tests
                if results.get(test) is not None or test not in results]
    assert outcome == "passed" and not failures, \
        f"{name}: " + ("; ".join(failures) or f"simulation {outcome}")


@pytest.mark.parametrize("group", [
    pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=KNOWN_FAILURES[name]))
    if name in KNOWN_FAILURES else name for name in GROUPS])
def test_mbist_resets(group):
    run_group(group)
