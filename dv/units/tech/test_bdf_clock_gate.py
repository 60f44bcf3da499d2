"""Clock gate test"""

import random

import cocotb
import pytest
from cocotb.triggers import ReadOnly, Timer

from dv.common.runner import REPO_ROOT, run_cocotb

HALF_PERIOD_STEPS = 5
STEPS = 4000


@cocotb.test()
async def enable_latched_while_clock_low(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    clk = 0
    enable = 0
    test_enable = 0
    latched = None
    passed_high = 0
    blocked_high = 0

    for step in range(STEPS):
        await Timer(1, unit="ns")

        # Toggle the clock on its own steps, change enables only between edges
        if step % HALF_PERIOD_STEPS == 0:
            clk ^= 1
        elif rng.random() < 0.4:
            enable = rng.getrandbits(1)
            test_enable = int(rng.random() < 0.2)
        dut.clk.value = clk
        dut.enable.value = enable
        dut.test_enable.value = test_enable
        await ReadOnly()

        # Compare with the transparent-low latch model
        if clk == 0:
            latched = enable | test_enable
        if latched is None:
            continue
        expected = clk & latched
        assert int(dut.gated_clk.value) == expected, (
            f"step {step}: clk {clk} enable {enable} test_enable {test_enable}"
        )
        if clk:
            passed_high += latched
            blocked_high += 1 - latched

    # Require both outcomes to have been seen
    assert passed_high > 0 and blocked_high > 0


@pytest.mark.parametrize("simulator", ["verilator", "icarus"])
def test_bdf_clock_gate(simulator):
    run_cocotb(
        "bdf_clock_gate",
        [REPO_ROOT / "rtl" / "tech" / "bdf_clock_gate.v"],
        __name__,
        simulator=simulator,
    )
