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
    "throttle_resets": ("small", ["ThrottleResetTest"]),
    "throttle_tap": ("small", ["ThrottleTapTest"]),
    "throttle_twin": ("small", ["ThrottleTwinTest"]),
}

# Groups that run in make regress only
REGRESS_GROUPS = ()

# Groups that fail on the present RTL, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("group", group_params(GROUPS, KNOWN_FAILURES, REGRESS_GROUPS))
def test_throttle(group):
    check_group("test_throttle", TEST_MODULE, GROUPS, group)
