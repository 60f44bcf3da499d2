# Shift throttling test runs

import pytest

from dv.top.groups import check_group, group_params

TEST_MODULE = "dv.top.throttle_tests"

# Groups of one build share its Verilator model and run in one simulation
GROUPS = {
    "throttle_levels": ("small", ["ThrottleLevelTest"]),
    "throttle_changes": ("small", ["ThrottleChangeTest", "ThrottleAbortTest"]),
    "throttle_check": ("small", ["ThrottleCheckTest", "ThrottleSensorClockTest"]),
    "throttle_divs": ("small", ["ThrottleDivTest"]),
    "throttle_topup": ("small", ["ThrottleTopUpTest"]),
}

# Groups that run in make regress only
REGRESS_GROUPS = ()

# Groups that fail on the present RTL, with the reason
THROTTLE_MISSING = ("the shift controller and the sequencer do not throttle yet: no wait cycles, "
                    "no thermal abort, no codes 29 to 31 and THR_RUN stays 0")
KNOWN_FAILURES = {name: THROTTLE_MISSING for name in GROUPS if name != "throttle_topup"}


@pytest.mark.parametrize("group", group_params(GROUPS, KNOWN_FAILURES, REGRESS_GROUPS))
def test_throttle(group):
    check_group("test_throttle", TEST_MODULE, GROUPS, group)
