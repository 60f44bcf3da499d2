"""Compactor and MISR unit tests"""

import random
from collections import deque

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.runner import REPO_ROOT, UNOPTIMIZED_BUILD_ARGS, run_cocotb
from dv.model.compactor import Compactor, Misr

CLOCK_PERIOD_PS = 16000
SEED = 20261223

MODE_BIST = 0
MODE_TOPUP = 1
MODE_RERUN = 2

BUILDS = {
    "c32_m32": {"NUM_CHAINS": 32, "MISR_WIDTH": 32},
    "c100_m16": {"NUM_CHAINS": 100, "MISR_WIDTH": 16},
}


class CompactorError(AssertionError):
    pass


class CompactorBench:
    """Plays the shift controller, the mask unit and the diagnosis unit"""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.chains = len(dut.cut_so)
        self.width = len(dut.misr_state)
        self.compactor = Compactor(self.chains, self.width)
        self.misr = Misr(self.width)
        self.expected = deque()
        self.words_seen = 0
        self.errors = []
        self.in_reset = True

    # Start the clock and leave reset
    async def start(self):
        dut = self.dut
        self.idle()
        dut.seq_mode.value = MODE_BIST
        dut.seq_load_first.value = 0
        dut.rst_n.value = 1
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.u_compactor.u_clock_hold.tb_clocks_on.value = 1
        cocotb.start_soon(self._monitor())
        await self.cycles(3)
        await self.release()

    async def release(self):
        self.dut.rst_n.value = 1
        await self.cycles(2)

    def idle(self):
        dut = self.dut
        dut.cut_so.value = 0
        dut.xmask_bits.value = 0
        dut.shift_slice.value = 0
        dut.shift_raw_slice.value = 0
        dut.diag_misr_clear.value = 0

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    # Compare every MISR input word and every MISR state with the model
    async def _monitor(self):
        dut = self.dut
        pending_word = None
        pending_clear = False
        while True:
            # Read after the drivers of this edge, so the inputs are those of the next edge
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.misr.clear()
                self.expected.clear()
                pending_word = None
                pending_clear = False
                continue

            # Apply what the last edge took, then compare the state
            if pending_clear:
                self.misr.clear()
            elif pending_word is not None:
                self.misr.step(pending_word)
            state = int(dut.misr_state.value)
            if state != self.misr.state:
                self.errors.append(f"misr_state 0x{state:x}, expected 0x{self.misr.state:x}")

            # Take the word in this cycle
            pending_word = None
            pending_clear = bool(int(dut.diag_misr_clear.value))
            if int(dut.cmp_misr_valid.value):
                word = int(dut.cmp_misr_in.value)
                self.words_seen += 1
                if not self.expected:
                    self.errors.append(f"cmp_misr_valid with 0x{word:x} and no slice due")
                else:
                    want = self.expected.popleft()
                    if word != want:
                        self.errors.append(f"cmp_misr_in 0x{word:x}, expected 0x{want:x}")
                pending_word = word
            if len(self.errors) > 8:
                return

    def check(self, label):
        if self.errors:
            raise CompactorError(f"{label}: " + "; ".join(self.errors[:4]))

    # One slice, held for a shift period
    async def slice(self, so_bits, mask_bits, div, counted, raw=False):
        dut = self.dut
        dut.cut_so.value = so_bits
        dut.xmask_bits.value = mask_bits
        if raw:
            dut.shift_raw_slice.value = 1
        else:
            dut.shift_slice.value = 1
        if counted:
            bits = np.array([[(so_bits >> chain) & 1 & ~(mask_bits >> chain) & 1
                              for chain in range(self.chains)]], dtype=np.uint8)
            self.expected.append(int(self.compactor.inputs(bits)[0]))
        await FallingEdge(dut.clk)
        dut.shift_slice.value = 0
        dut.shift_raw_slice.value = 0

        # Check the sample register one cycle after the slice edge
        sample = int(dut.cmp_so_sample.value)
        if sample != so_bits:
            self.errors.append(f"cmp_so_sample 0x{sample:x}, expected 0x{so_bits:x}")
        await self.cycles(div - 1)

    async def clear(self):
        """Clear the MISR once the slices in flight have reached it."""
        await self.cycles(3)
        self.dut.diag_misr_clear.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.diag_misr_clear.value = 0
        await self.cycles(1)

    def mask_for(self, rng, kind):
        full = (1 << self.chains) - 1
        if kind == "none":
            return 0
        if kind == "all":
            return full
        if kind == "sparse":
            return sum(1 << chain for chain in range(self.chains) if rng.random() < 0.1)
        return rng.getrandbits(self.chains)

    async def session(self, rng, mode, loads, slices, div):
        """Run the unloads of one session, load 0 first, and clear the MISR after it."""
        dut = self.dut
        dut.seq_mode.value = mode
        for load in range(loads):
            dut.seq_load_first.value = int(load == 0)
            kind = rng.choice(("none", "sparse", "random", "all"))
            counted = load > 0 and mode in (MODE_BIST, MODE_TOPUP)
            for _ in range(slices):
                await self.slice(rng.getrandbits(self.chains), self.mask_for(rng, kind), div,
                                 counted)
            if load > 0 and rng.random() < 0.3:
                await self.clear()
        await self.clear()
        dut.seq_load_first.value = 0


@cocotb.test()
async def sessions_against_model(dut):
    """BIST and top-up unloads against the model's compactor and MISR"""
    bench = CompactorBench(dut)
    await bench.start()
    rng = random.Random(SEED)

    for index in range(12):
        mode = rng.choice((MODE_BIST, MODE_TOPUP))
        loads = rng.randrange(2, 6)
        slices = rng.randrange(2, 10)
        div = rng.choice((2, 4, 8))
        bench.log.info("session %d: mode %d, %d loads of %d slices, DIV %d", index, mode, loads,
                       slices, div)
        await bench.session(rng, mode, loads, slices, div)
        bench.check(f"session {index}")

    # Walk a single one through every chain, so every column is seen alone
    bench.log.info("one chain at a time")
    dut.seq_mode.value = MODE_BIST
    dut.seq_load_first.value = 0
    for chain in range(bench.chains):
        await bench.slice(1 << chain, 0, 2, True)
    await bench.clear()
    bench.check("single chains")
    assert not bench.expected, f"{len(bench.expected)} slices never reached the MISR"
    assert bench.words_seen > 0, "the MISR took no word"


@cocotb.test()
async def rerun_and_first_load(dut):
    """No MISR input from load 0, from a re-run or from raw slices"""
    bench = CompactorBench(dut)
    await bench.start()
    rng = random.Random(SEED + 1)

    # Leave a known signature in the MISR first
    bench.log.info("BIST session to load the MISR")
    dut.seq_mode.value = MODE_BIST
    dut.seq_load_first.value = 0
    for _ in range(6):
        await bench.slice(rng.getrandbits(bench.chains), 0, 2, True)
    await bench.cycles(4)

    # Slices that must not reach it
    bench.log.info("load 0, re-run and raw slices")
    dut.seq_load_first.value = 1
    for _ in range(5):
        await bench.slice(rng.getrandbits(bench.chains), 0, 4, False)
    dut.seq_load_first.value = 0
    dut.seq_mode.value = MODE_RERUN
    for _ in range(5):
        await bench.slice(rng.getrandbits(bench.chains), 0, 2, False)
    for _ in range(5):
        await bench.slice(rng.getrandbits(bench.chains), 0, 2, False, raw=True)
    await bench.cycles(4)
    bench.check("slices outside the MISR")
    assert bench.misr.state != 0, "the check needs a signature other than zero"

    await bench.clear()
    bench.check("clear")


@cocotb.test()
async def reset_mid_unload(dut):
    """rst_n during an unload clears the MISR and drops the slices in flight"""
    bench = CompactorBench(dut)
    await bench.start()
    rng = random.Random(SEED + 2)

    for round_index in range(4):
        bench.log.info("reset round %d", round_index)
        dut.seq_mode.value = MODE_TOPUP
        dut.seq_load_first.value = 0
        for _ in range(rng.randrange(3, 8)):
            await bench.slice(rng.getrandbits(bench.chains), 0, rng.choice((2, 4)), True)

        # Fall with a slice in the pipeline
        dut.cut_so.value = rng.getrandbits(bench.chains)
        dut.shift_slice.value = 1
        await FallingEdge(dut.clk)
        dut.shift_slice.value = 0
        dut.rst_n.value = 0
        await bench.cycles(rng.randrange(1, 4))
        if int(dut.misr_state.value) or int(dut.cmp_misr_valid.value):
            raise CompactorError("MISR state or input valid while rst_n is low")
        await bench.release()
        bench.check(f"reset round {round_index}")

        # Start again in the first cycle after the release
        await bench.session(rng, MODE_BIST, 3, 4, 2)
        bench.check(f"session after reset round {round_index}")


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_bdf_compactor(build, **kwargs):
    # Compile without C++ optimization, because the simulation is short
    rtl = REPO_ROOT / "rtl"
    here = REPO_ROOT / "dv" / "units" / "compactor"
    run_cocotb(
        "tb_compactor",
        [
            rtl / "bdf_compactor.v",
            rtl / "bdf_misr.v",
            rtl / "sva" / "bdf_compactor_checker.sv",
            here / "bdf_compactor_bind.sv",
            here / "tb_compactor.v",
        ],
        __name__,
        includes=[rtl / "include"],
        parameters=BUILDS[build],
        plusargs=[f"+build={build}"],
        build_args=UNOPTIMIZED_BUILD_ARGS,
        **kwargs,
    )
