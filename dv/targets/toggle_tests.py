# Shift toggle runs on the reference CUT

import json
import logging
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from dv.model import regs

CLOCK_PERIOD_NS = 16
POLL_CYCLES = 512
ACK_DELAY_CYCLES = 4
TOGGLE_SPACING = 8

# Throttle registers read back after a throttled run
THR_RUN = 0x7414
THR_ADDED = 0x7418
THR_MAX_LEVEL_MASK = 0x3


def counter(handle):
    return int(handle.value.to_unsigned())


def counters(dut):
    """Shift pulses, pulses with the scan enables apart, and cell toggles so far."""
    block = dut.g_toggles
    return counter(block.tgl_edges_q), counter(block.tgl_bad_q), counter(block.tgl_toggles_q)


async def acknowledge_resets(dut):
    """Follow rst_req with rst_ack four cycles later, as a reset controller would."""
    history = [0] * ACK_DELAY_CYCLES
    while True:
        await RisingEdge(dut.clk)
        history = [int(dut.rst_req.value)] + history[:-1]
        dut.rst_ack.value = history[-1]


class BusyCycles:
    """Counts the clk cycles in which the sequencer is busy."""

    def __init__(self, dut):
        self.count = 0
        cocotb.start_soon(self.watch(dut))

    async def watch(self, dut):
        busy = dut.u_lbist.seq_busy
        while True:
            await RisingEdge(dut.clk)
            if busy.value.is_resolvable and int(busy.value):
                self.count += 1


async def convert(dut, code):
    """Give the block one temperature conversion, with the code set before the toggle."""
    await FallingEdge(dut.clk)
    dut.mon_temp_code.value = code
    dut.mon_temp_toggle.value = int(dut.mon_temp_toggle.value) ^ 1
    await ClockCycles(dut.clk, TOGGLE_SPACING)


LOGGER = logging.getLogger("cocotb.toggle")


def log(message):
    LOGGER.info(message)


async def read(host, address):
    return int.from_bytes(await host.read(address), "little")


async def run_session(dut, host, run, cycle_limit, busy):
    """Program one run, start it and wait for done. Returns what the run left behind."""
    for address, data in run["writes"]:
        await host.write(address, data)
    pulses_before, bad_before, toggles_before = counters(dut)
    busy_before = busy.count

    # Start, hold a level 3 run for its hold cycles, and poll for done
    await host.write(regs.CTRL, regs.START_KEY)
    held = dict(hold_pulses=0, hold_toggles=0, hold_cycles=0)
    if run["hold_cycles"]:
        await ClockCycles(dut.clk, run["hold_cycles"])
        pulses, _, toggles = counters(dut)
        held = dict(hold_pulses=pulses - pulses_before, hold_toggles=toggles - toggles_before,
                    hold_cycles=busy.count - busy_before)
        await FallingEdge(dut.clk)
        dut.mon_vdd_warn.value = 0
    cycles = 0
    sticky = 0
    while not sticky & regs.STICKY_DONE:
        await ClockCycles(dut.clk, POLL_CYCLES)
        cycles += POLL_CYCLES
        sticky = await read(host, regs.STICKY)
        assert not sticky & regs.STICKY_CONFIG_ERROR, \
            f"fill {run['fill']}: configuration error {await read(host, regs.ERROR_INFO):#x}"
        assert cycles < cycle_limit, f"fill {run['fill']}: no done after {cycles} cycles"

    # Read the record and the throttle counters, and clear the sticky bits for the next run
    record = [await read(host, regs.result_address(0, 4 * word)) for word in range(8)]
    added = await read(host, THR_ADDED)
    max_level = await read(host, THR_RUN) & THR_MAX_LEVEL_MASK
    await host.write(regs.STICKY, regs.STICKY_MASK)
    pulses, bad_pulses, toggles = counters(dut)
    if run["hold_cycles"]:
        await FallingEdge(dut.clk)
        dut.mon_vdd_warn.value = 1
    return dict(
        fill=run["fill"],
        level=run["level"],
        pulses=pulses - pulses_before,
        toggles=toggles - toggles_before,
        bad_pulses=bad_pulses - bad_before,
        sticky=sticky,
        record=record,
        cycles=busy.count - busy_before,
        added=added,
        max_level=max_level,
        **held,
    )


@cocotb.test()
async def toggle_runs(dut):
    plan = json.loads(Path(cocotb.plusargs["bdf_toggle_plan"]).read_text())
    results_path = Path(cocotb.plusargs["bdf_toggle_results"])

    # Reset with the TAP held in reset and the CUT in functional reset
    # Both resets get a falling edge, because every variable starts from a random value,
    # and the clock starts a period later, because the bound checkers would otherwise
    # sample the random state. The CUT stays in functional reset outside test mode, so
    # every session starts from zero state.
    dut.rst_n.value = 1
    dut.trst_n.value = 1
    dut.clk.value = 0
    for name in ("rst_ack", "func_rst_n", "tck", "tms", "tdi", "chan_in"):
        getattr(dut, name).value = 0
    await Timer(CLOCK_PERIOD_NS, unit="ns")
    dut.rst_n.value = 0
    dut.trst_n.value = 0
    await Timer(CLOCK_PERIOD_NS, unit="ns")
    x_src = counter(dut.x_src)
    assert x_src == plan["x_src"], f"x_src is {x_src:#04x}, the plan holds {plan['x_src']:#04x}"
    dut.tb_clocks_on.value = 1
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
    bus = ApbBus(dut, None, optional_signals=["penable", "pstrb", "pprot", "pslverr"])
    host = ApbMaster(bus, dut.clk, timeout_max=64)
    host.log.setLevel(logging.WARNING)
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    cocotb.start_soon(acknowledge_resets(dut))
    busy = BusyCycles(dut)
    await ClockCycles(dut.clk, 4)

    # Take a cool code and raise the warning, which act only while throttling is enabled
    await convert(dut, 0)
    await FallingEdge(dut.clk)
    dut.mon_vdd_warn.value = 1
    await ClockCycles(dut.clk, 4)

    # One run per fill setting, then one per throttle level
    results = []
    for run in plan["runs"]:
        result = await run_session(dut, host, run, plan["cycle_limit"], busy)
        label = f"fill {run['fill']}" + ("" if run["level"] is None else f", level {run['level']}")
        log(f"{label}: {result['pulses']} shift pulses, {result['toggles']} cell toggles, "
            f"sticky {result['sticky']:#x}, {result['cycles']} busy cycles, THR_ADDED "
            f"{result['added']}")
        results.append(result)
        results_path.write_text(json.dumps(results, indent=1))
