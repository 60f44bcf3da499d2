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
CHECKER_ON_TEST_MODE = (
    "a_no_scan_in_mission of the bound top-level checker stops the simulation in a run of one "
    "domain, in which cut_se[D] is high while cut_test_mode stays low")
KNOWN_FAILURES = {
    "twin_reference_domains": CHECKER_ON_TEST_MODE,
    "twin_small_domains": CHECKER_ON_TEST_MODE,
}


@pytest.mark.parametrize("group", group_params(GROUPS, KNOWN_FAILURES))
def test_twin(group):
    check_group("test_twin", TEST_MODULE, GROUPS, group)
