# TAP and bridge test runs

import pytest

from dv.common.runner import run_build, verilator_seed_for
from dv.top.builds import BUILDS, TOPLEVEL

TEST_MODULE = "dv.top.jtag_tests"
BUILD_NAME = "small"
TESTS = [
    "TapInstructionTest",
    "TapPauseTest",
    "IjtagNetworkTest",
    "UpdateEdgeTest",
    "BridgeReadTest",
    "BridgeWriteTest",
    "TapStartTest",
    "CollisionTest",
    "BridgeResetTest",
    "BridgeBothResetsTest",
    "ResetAloneTest",
]


@pytest.fixture(scope="module")
def jtag_results(request):
    """Build the small configuration once and run the selected tests in one simulation."""
    selected = {item.callspec.params["name"] for item in request.session.items
                if item.originalname == "test_jtag"}
    tests = [name for name in TESTS if name in selected]
    return run_build("[test_jtag]", TOPLEVEL, TEST_MODULE, BUILDS[BUILD_NAME], tests,
                     verilator_seed=verilator_seed_for(TEST_MODULE, BUILD_NAME))


@pytest.mark.parametrize("name", TESTS)
def test_jtag(name, jtag_results):
    results, outcome = jtag_results
    assert name in results, f"{name} has no result, the simulation {outcome}"
    assert results[name] is None, f"{name}: {results[name]}"
