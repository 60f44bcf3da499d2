"""Reset synchronizer test"""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from dv.common.runner import REPO_ROOT, run_cocotb

RELEASE_EDGES = 2


async def expect_output(dut, value, message):
    await ReadOnly()
    assert int(dut.rst_n_out.value) == value, message


@cocotb.test()
async def assert_and_release(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())

    # Assert at once from an unknown start
    dut.rst_n_in.value = 0
    await Timer(1, unit="ns")
    await expect_output(dut, 0, "output follows input low without a clock edge")

    for trial in range(20):
        # Hold reset for a few edges
        for _ in range(rng.randint(1, 4)):
            await RisingEdge(dut.clk)
            await expect_output(dut, 0, f"trial {trial}: held low in reset")

        # Release between edges, at a random point of the period
        await FallingEdge(dut.clk)
        await Timer(rng.randint(1, 3), unit="ns")
        dut.rst_n_in.value = 1
        for edge in range(RELEASE_EDGES):
            await Timer(1, unit="ns")
            await expect_output(dut, 0, f"trial {trial}: low before edge {edge + 1}")
            await RisingEdge(dut.clk)
        await expect_output(dut, 1, f"trial {trial}: high after {RELEASE_EDGES} edges")

        # Stay released for a while
        for _ in range(rng.randint(1, 6)):
            await RisingEdge(dut.clk)
            await expect_output(dut, 1, f"trial {trial}: stays high")

        # Assert again in mid-period, sometimes before the release completes
        await Timer(rng.randint(1, 9), unit="ns")
        dut.rst_n_in.value = 0
        await Timer(1, unit="ns")
        await expect_output(dut, 0, f"trial {trial}: asynchronous assertion")

    # Cut a release short after one edge
    await FallingEdge(dut.clk)
    dut.rst_n_in.value = 1
    await RisingEdge(dut.clk)
    await Timer(2, unit="ns")
    dut.rst_n_in.value = 0
    await Timer(1, unit="ns")
    await expect_output(dut, 0, "short release")
    await RisingEdge(dut.clk)
    await expect_output(dut, 0, "short release does not reach the output")


@pytest.mark.parametrize("simulator", ["verilator", "icarus"])
def test_bdf_reset_sync(simulator):
    run_cocotb(
        "bdf_reset_sync",
        [REPO_ROOT / "rtl" / "tech" / "bdf_reset_sync.v"],
        __name__,
        simulator=simulator,
    )
