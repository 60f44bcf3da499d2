# Memory BIST abort, reset, lock and check runs

import pytest

from dv.top.groups import check_group, group_params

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

# Groups that run in make regress only
REGRESS_GROUPS = ("tap_windows",)

# Groups that fail on the present RTL, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("group", group_params(GROUPS, KNOWN_FAILURES, REGRESS_GROUPS))
def test_mbist_resets(group):
    check_group("test_mbist_resets", TEST_MODULE, GROUPS, group)
