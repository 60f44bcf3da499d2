# Mission twin test runs

import pytest

from dv.top.groups import check_group, group_params

TEST_MODULE = "dv.top.twin_tests"

# Groups of one build share its Verilator model and run in one simulation
GROUPS = {
    "twin_reference": ("reference_cut", ["TwinMissionTest"]),
    "twin_small": ("small", ["TwinMissionTest"]),
    "twin_reference_domains": ("reference_cut", ["TwinDomainRunTest"]),
    "twin_small_domains": ("small", ["TwinDomainRunTest"]),
}

# Groups that fail on the present RTL, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("group", group_params(GROUPS, KNOWN_FAILURES))
def test_twin(group):
    check_group("test_twin", TEST_MODULE, GROUPS, group)
