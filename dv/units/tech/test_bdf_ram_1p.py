"""Single-port RAM test"""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.common.runner import REPO_ROOT, run_cocotb

CYCLES = 3000


@cocotb.test()
async def random_traffic(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    rng = random.Random(cocotb.RANDOM_SEED)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.enable.value = 0
    dut.write_enable.value = 0
    dut.address.value = 0
    dut.write_data.value = 0
    contents = {}

    # Fill every word
    for address in range(depth):
        await FallingEdge(dut.clk)
        contents[address] = rng.getrandbits(width)
        dut.enable.value = 1
        dut.write_enable.value = 1
        dut.address.value = address
        dut.write_data.value = contents[address]

    # Mix reads, writes and idle cycles
    last_read = None
    reads = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        choice = rng.random()
        address = rng.randrange(depth)
        data = rng.getrandbits(width)
        enable = int(choice >= 0.2)
        write = int(choice >= 0.6)
        dut.enable.value = enable
        dut.write_enable.value = write
        dut.address.value = address
        dut.write_data.value = data
        if not enable and rng.random() < 0.5:
            dut.write_enable.value = 1

        # Update the model at the edge
        await RisingEdge(dut.clk)
        if enable and write:
            contents[address] = data
            last_read = None
        elif enable:
            last_read = contents[address]
            reads += 1

        # Check read data after a read, and held while disabled
        await ReadOnly()
        if enable and not write:
            assert dut.read_data.value.to_unsigned() == last_read, f"cycle {cycle}: read {address}"
        elif not enable and last_read is not None:
            assert dut.read_data.value.to_unsigned() == last_read, f"cycle {cycle}: held"

    assert reads > CYCLES // 4


@pytest.mark.parametrize(
    "simulator, parameters",
    [
        ("verilator", {"DEPTH": 256, "WIDTH": 64}),
        ("verilator", {"DEPTH": 24, "WIDTH": 40}),
        ("verilator", {"DEPTH": 1, "WIDTH": 16}),
        ("icarus", {"DEPTH": 24, "WIDTH": 40}),
    ],
    ids=["verilator-256x64", "verilator-24x40", "verilator-1x16", "icarus-24x40"],
)
def test_bdf_ram_1p(simulator, parameters):
    run_cocotb(
        "bdf_ram_1p",
        [REPO_ROOT / "rtl" / "tech" / "bdf_ram_1p.v"],
        __name__,
        parameters=parameters,
        simulator=simulator,
    )
