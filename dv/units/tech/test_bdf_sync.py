"""Two-flop synchronizer test"""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from dv.common.runner import REPO_ROOT, run_cocotb

CYCLES = 400


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.data_in.value = 0
    await Timer(23, unit="ns")


@cocotb.test()
async def delay_and_reset(dut):
    width = len(dut.data_in)
    reset_value = int(dut.RESET_VALUE.value)
    rng = random.Random(cocotb.RANDOM_SEED)
    await start(dut)

    # Check the reset value while reset is held
    await ReadOnly()
    assert dut.data_out.value.to_unsigned() == reset_value

    # Release reset away from the clock edge
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    meta, out = reset_value, reset_value

    for cycle in range(CYCLES):
        # Drive new data between rising edges
        data = rng.getrandbits(width)
        dut.data_in.value = data

        # Compare with the two-stage model
        await RisingEdge(dut.clk)
        meta, out = data, meta
        await ReadOnly()
        assert dut.data_out.value.to_unsigned() == out, f"cycle {cycle}"
        await FallingEdge(dut.clk)

        # Assert reset in mid-traffic now and then
        if cycle % 97 == 50:
            await Timer(3, unit="ns")
            dut.rst_n.value = 0
            await Timer(1, unit="ns")
            await ReadOnly()
            assert dut.data_out.value.to_unsigned() == reset_value, "asynchronous reset"
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert dut.data_out.value.to_unsigned() == reset_value, "held in reset"
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            meta, out = reset_value, reset_value


@pytest.mark.parametrize(
    "simulator, parameters",
    [
        ("verilator", {}),
        ("verilator", {"WIDTH": 7, "RESET_VALUE": "7'h55"}),
        ("icarus", {"WIDTH": 7, "RESET_VALUE": "7'h2a"}),
    ],
    ids=["verilator-default", "verilator-width7", "icarus-width7"],
)
def test_bdf_sync(simulator, parameters):
    run_cocotb(
        "bdf_sync",
        [REPO_ROOT / "rtl" / "tech" / "bdf_sync.v"],
        __name__,
        parameters=parameters,
        simulator=simulator,
    )
