# Gate-level tests

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly

from pyuvm import uvm_root

from dv.top.tb_env import CLOCK_PERIOD_PS
from dv.top.top_tests import SIM_TIMEOUT_MS, BuildSmokeTest

CONTROL_OUTPUTS = (
    "cut_se", "cut_clk", "cut_test_mode", "cut_tp_ctrl_en", "cut_tp_obs_en", "rst_req", "irq",
    "tdo_en", "chan_strobe", "PREADY", "PSLVERR", "mbist_cmd_op", "mbist_mem_sel",
    "mbist_chain_si", "cut_domain_test", "cut_iso", "rst_domains", "ssn_data_out",
)
TCK_PERIOD_PS = 4 * CLOCK_PERIOD_PS
RESET_CYCLES = 8
SETTLE_CYCLES = 8
WATCH_CYCLES = 256


def unknown_outputs(dut):
    """Control outputs with an X or Z bit, with their values."""
    found = []
    for name in CONTROL_OUTPUTS:
        value = getattr(dut, name).value
        if not value.is_resolvable:
            found.append(f"{name}={value}")
    return found


@cocotb.test()
async def reset_from_x_test(dut):
    """Every control output is known after reset, starting from X."""
    log = dut._log

    # Drive every input to a known value with both resets released
    for name in ("PSEL", "PENABLE", "PWRITE", "PADDR", "PWDATA", "PSTRB", "PPROT", "tdi",
                 "chan_in", "ssn_data_in", "rst_ack", "func_rst_n"):
        getattr(dut, name).value = 0
    dut.tms.value = 1
    dut.rst_n.value = 1
    dut.trst_n.value = 1
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
    Clock(dut.tck, TCK_PERIOD_PS, unit="ps").start(start_high=False)
    Clock(dut.ssn_clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)

    # Let the clocks reach the netlist, which the bench holds off until this is set
    dut.tb_clocks_on.value = 1

    # Show that the check sees the power-up X before any reset
    await ClockCycles(dut.clk, RESET_CYCLES)
    before = []
    for _ in range(2):
        await dut.clk.value_change
        await ReadOnly()
        before += unknown_outputs(dut)
    log.info(f"before reset, unknown control outputs: {' '.join(before) or 'none'}")
    assert before, "no control output is X before reset, so the X check shows nothing"

    # Pulse both resets with the clocks running
    await ClockCycles(dut.clk, 1)
    dut.rst_n.value = 0
    dut.trst_n.value = 0
    await ClockCycles(dut.clk, RESET_CYCLES)
    dut.rst_n.value = 1
    dut.trst_n.value = 1
    await ClockCycles(dut.clk, SETTLE_CYCLES)

    # Check after both edges of clk for a while after reset
    for edge in range(2 * WATCH_CYCLES):
        await dut.clk.value_change
        await ReadOnly()
        after = unknown_outputs(dut)
        assert not after, f"{SETTLE_CYCLES + edge // 2} cycles after reset: {' '.join(after)}"
    log.info(f"after reset, every control output known for {WATCH_CYCLES} cycles")


@cocotb.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
async def bist_smoke_test(dut):
    """The top-level smoke test, with its goldens from the model."""
    await uvm_root().run_test(BuildSmokeTest)
