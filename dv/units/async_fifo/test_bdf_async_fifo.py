"""Stream FIFO unit tests"""

import random
import time

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import Combine, FallingEdge, ReadOnly, Timer
from cocotb.utils import get_sim_time

from dv.common.runner import (
    REPO_ROOT,
    UNOPTIMIZED_BUILD_ARGS,
    results_since,
    run_cocotb,
    sim_dir,
)

SEED = 20261222
WIDTH = 4

# Receive and transmit FIFOs of bdf_ssn as (name, DEPTH_LOG2)
FIFOS = (("rx", 5), ("tx", 3))

# Clock periods in ps as (name, write side, read side)
PAIRINGS = (
    ("equal", 16000, 16000),
    ("read_faster", 16000, 10000),
    ("write_faster", 10000, 16000),
    ("read_slower", 16000, 41000),
    ("write_slower", 41000, 16000),
    ("near_equal", 16000, 16200),
)

# A written word can be taken at any read edge at least this many read cycles later
VISIBLE_CYCLES = 4

# An emptying ends within this many cycles of the slower clock
EMPTYING_CYCLES = 12

# Cycles of the slower clock that any wait may last
WAIT_LIMIT = 200

REPORTED_ERRORS = 12

TESTS = [
    "fifo_traffic",
    "fifo_full_and_empty",
    "fifo_emptying",
    "fifo_resets",
]

# Tests that fail against the design, with the reason, kept as strict expected failures
KNOWN_FAILURES = {}


def progress(message):
    print(f"[async_fifo] {message}", flush=True)


def now_ps():
    return get_sim_time("ps")


class FifoBench:
    """Drives one bdf_async_fifo and checks it against a scoreboard of accepted words.

    Each side samples the outputs at the falling edge of its clock, which shows the state
    that the next rising edge acts on, and drives its inputs for that edge.
    """

    def __init__(self, dut, prefix, depth_log2, seed):
        self.dut = dut
        self.name = f"{prefix} ({1 << depth_log2} words)"
        self.depth = 1 << depth_log2
        self.rng = random.Random(seed)
        self.signal = {port: getattr(dut, f"{prefix}_{port}") for port in (
            "wr_clk", "wr_rst_n", "wr_valid", "wr_data", "wr_full", "wr_drop",
            "wr_emptying", "wr_free", "rd_clk", "rd_rst_n", "rd_take", "rd_empty_start",
            "rd_valid", "rd_data", "rd_count", "rd_emptying")}
        self.check_gate = getattr(dut, f"u_{prefix}_fifo").u_check_gate.check_on
        self.clocks = {}
        self.periods = {"wr": 16000, "rd": 16000}
        self.errors = 0
        self.step = "start-up"

        # Scoreboard
        self.words = {}
        self.written = 0
        self.head = 0
        self.boundary = 0
        self.blind = False
        self.emptying = False
        self.emptying_timed = False
        self.emptying_start = 0
        self.request_seen = False
        self.gate_pending = False
        self.last_take_edge = None
        self.last_count = 0
        self.read_release_edge = 0
        self.rd_reset_time = 0

        # Side state
        self.wr_in_reset = True
        self.rd_in_reset = True
        self.wr_release = False
        self.rd_release = False
        self.rd_start_after_release = False
        self.rd_start_now = False
        self.first_write = False

        # Traffic knobs
        self.write_rate = 0.0
        self.take_rate = 0.0
        self.start_rate = 0.0

        # Counts
        self.accepted = 0
        self.dropped = 0
        self.taken = 0
        self.emptied = 0
        self.emptyings = 0
        self.resets = 0

    # Checks

    def error(self, message):
        self.errors += 1
        if self.errors <= REPORTED_ERRORS:
            self.dut._log.error("%s at %d ps, %s: %s", self.name, now_ps(), self.step, message)

    def finish(self, test):
        progress(f"{test} {self.name}: {self.accepted} words accepted, {self.dropped} dropped "
                 f"while full, {self.taken} taken, {self.emptied} emptied in "
                 f"{self.emptyings} emptyings, {self.resets} resets")
        assert self.errors == 0, f"{self.name}: {self.errors} mismatches, the first ones logged"
        assert self.taken > 0, f"{self.name}: no word was taken"

    def held(self):
        return self.written - self.head

    # Clocks

    async def set_clocks(self, write_period, read_period):
        """Restart both clocks at new periods and random phases."""
        self.step = f"write {write_period} ps, read {read_period} ps"
        for clock in self.clocks.values():
            clock.stop()
        self.periods = {"wr": write_period, "rd": read_period}
        tasks = []
        for side, period in self.periods.items():
            phase = self.rng.randrange(0, period // 2)
            tasks.append(cocotb.start_soon(self.start_clock(side, period, phase)))
        await Combine(*tasks)

    async def start_clock(self, side, period, phase):
        await Timer(phase + 2, "ps")
        clock = Clock(self.signal[f"{side}_clk"], period, unit="ps")
        clock.start(start_high=False)
        self.clocks[side] = clock

    def slow_period(self):
        return max(self.periods.values())

    async def slow_cycles(self, cycles):
        await Timer(cycles * self.slow_period(), "ps")

    # Start-up

    async def start(self):
        for port in ("wr_valid", "wr_data", "rd_take", "rd_empty_start"):
            self.signal[port].value = 0
        self.signal["wr_rst_n"].value = 1
        self.signal["rd_rst_n"].value = 1
        self.check_gate.value = 1
        await Timer(50, "ns")
        self.signal["wr_rst_n"].value = 0
        self.signal["rd_rst_n"].value = 0
        self.rd_reset_time = now_ps()
        await Timer(50, "ns")
        await self.set_clocks(16000, 16000)
        cocotb.start_soon(self.write_side())
        cocotb.start_soon(self.read_side())
        await self.slow_cycles(3)
        self.wr_release = True
        self.rd_release = True
        await self.slow_cycles(3)

    # Write side

    async def write_side(self):
        wr = self.signal
        while True:
            await FallingEdge(wr["wr_clk"])
            edge = now_ps() + self.periods["wr"] // 2
            first = False
            if self.gate_pending:
                self.gate_pending = False
                self.check_gate.value = 1
            if self.wr_release:
                self.wr_release = False
                self.wr_in_reset = False
                wr["wr_rst_n"].value = 1
                first = self.first_write

            # Sample the registered outputs
            full = int(wr["wr_full"].value)
            free = int(wr["wr_free"].value)
            emptying = int(wr["wr_emptying"].value)

            # Offer a word, also while in reset, where it must not be taken
            offer = first or self.wr_in_reset or self.rng.random() < self.write_rate
            data = self.rng.getrandbits(WIDTH)
            wr["wr_valid"].value = int(offer)
            wr["wr_data"].value = data
            await ReadOnly()
            if self.wr_in_reset or int(wr["wr_rst_n"].value) == 0:
                continue
            drop = int(wr["wr_drop"].value)

            # Check full and drop
            if full != int(free == 0):
                self.error(f"wr_full {full} with wr_free {free}")
            want_drop = int(offer and full and not emptying)
            if drop != want_drop:
                self.error(f"wr_drop {drop}, expected {want_drop} (offered {int(offer)}, "
                           f"full {full}, emptying {emptying})")
            if not self.blind and not self.emptying and free + self.held() > self.depth:
                self.error(f"wr_free {free} with {self.held()} words held")
            if not self.blind and free > self.depth:
                self.error(f"wr_free {free} above the depth")

            # Mark the words that an emptying removes
            if emptying:
                self.boundary = self.written
                if self.emptying:
                    self.request_seen = True
                    self.gate_pending = self.blind

            # Accept
            if offer and not full and not emptying:
                self.words[self.written] = (data, edge)
                self.written += 1
                self.accepted += 1
            elif offer and full and not emptying:
                self.dropped += 1

    # Read side

    async def read_side(self):
        rd = self.signal
        emptying_before = 0
        while True:
            await FallingEdge(rd["rd_clk"])
            period = self.periods["rd"]
            edge = now_ps() + period // 2
            released = False
            if self.rd_release:
                self.rd_release = False
                self.rd_in_reset = False
                rd["rd_rst_n"].value = 1
                released = True
                self.read_release_edge = edge

            valid = int(rd["rd_valid"].value)
            data = int(rd["rd_data"].value)
            count = int(rd["rd_count"].value)
            emptying = int(rd["rd_emptying"].value)

            # Show nothing in reset
            # A reset asserted in this time step has not reached the outputs yet
            if self.rd_in_reset:
                rd["rd_take"].value = 0
                rd["rd_empty_start"].value = 0
                if now_ps() > self.rd_reset_time and (valid or count):
                    self.error(f"rd_valid {valid} and rd_count {count} in reset")
                emptying_before = 0
                self.last_take_edge = None
                continue
            if released and (valid or count or emptying):
                self.error(f"rd_valid {valid}, rd_count {count}, rd_emptying {emptying} in the "
                           f"first cycle after reset")

            # End an emptying
            if self.emptying and emptying_before and not emptying:
                if not self.request_seen:
                    self.error("emptying ended before the write side showed the request")
                elapsed = edge - period - self.emptying_start
                if self.emptying_timed and elapsed > EMPTYING_CYCLES * self.slow_period():
                    self.error(f"emptying took {elapsed} ps, more than {EMPTYING_CYCLES} cycles "
                               f"of {self.slow_period()} ps")
                for index in range(self.head, self.boundary):
                    self.words.pop(index, None)
                self.emptied += max(0, self.boundary - self.head)
                self.head = max(self.head, self.boundary)
                self.emptying = False
                self.blind = False
                self.emptyings += 1
            emptying_before = emptying

            # Show nothing while emptying
            if self.emptying and (valid or count or not emptying):
                self.error(f"rd_valid {valid}, rd_count {count}, rd_emptying {emptying} "
                           f"during an emptying")

            # Check the head word and the count
            if not self.emptying and not self.blind:
                self.check_head(valid, data, count, edge, period)

            # Take or empty
            start = self.rd_start_now or (released and self.rd_start_after_release)
            start = start or (not self.blind and self.rng.random() < self.start_rate)
            self.rd_start_now = False
            take = (not start and valid and not self.emptying and not self.blind and
                    self.held() > 0 and self.rng.random() < self.take_rate)
            rd["rd_take"].value = int(take)
            rd["rd_empty_start"].value = int(start)
            self.last_count = count
            self.last_take_edge = edge if take else None
            if take:
                self.words.pop(self.head, None)
                self.head += 1
                self.taken += 1
            if start:
                self.emptying_timed = (not self.emptying and not self.wr_in_reset)
                if not self.emptying:
                    self.emptying_start = edge
                self.emptying = True
                self.request_seen = False

    def check_head(self, valid, data, count, edge, period):
        held = self.held()
        if held < 0 or (held > 0 and self.head not in self.words):
            self.error(f"scoreboard lost its place at word {self.head} of {self.written}")
            return
        if count > held:
            self.error(f"rd_count {count} with {held} words held")
        if valid:
            if held == 0:
                self.error(f"rd_valid with no word held, rd_data {data:x}")
                return
            want = self.words[self.head][0]
            if data != want:
                self.error(f"rd_data {data:x} for word {self.head}, expected {want:x}")
            if count < 1:
                self.error("rd_count 0 with rd_valid high")
            return

        # Present a word that has had time to cross
        if held == 0:
            return
        visible = max(self.words[self.head][1], self.read_release_edge) + VISIBLE_CYCLES * period
        if self.last_take_edge is not None:
            if self.last_count > 1:
                self.error(f"no head word after a take at rd_count {self.last_count}")
            elif visible <= self.last_take_edge:
                self.error(f"no head word after a take, word {self.head} written "
                           f"{edge - self.words[self.head][1]} ps earlier")
        elif visible <= edge:
            self.error(f"word {self.head} not presented {edge - self.words[self.head][1]} ps "
                       f"after its write edge")

    # Scenario steps

    async def traffic(self, cycles, write_rate, take_rate, start_rate=0.0):
        self.write_rate = write_rate
        self.take_rate = take_rate
        self.start_rate = start_rate
        await self.slow_cycles(cycles)

    async def settle(self):
        """Stop both sides, let every pointer cross and compare the counts exactly."""
        self.write_rate = 0.0
        self.take_rate = 0.0
        self.start_rate = 0.0
        await self.wait_for(lambda: not (self.emptying or self.blind or self.wr_in_reset or
                                         self.rd_in_reset), "the end of an emptying or reset")
        await self.slow_cycles(VISIBLE_CYCLES + 4)
        await FallingEdge(self.signal["rd_clk"])
        held = self.held()
        count = int(self.signal["rd_count"].value)
        valid = int(self.signal["rd_valid"].value)
        if count != held or valid != int(held > 0):
            self.error(f"settled with rd_count {count} and rd_valid {valid}, "
                       f"{held} words held")
        await FallingEdge(self.signal["wr_clk"])
        free = int(self.signal["wr_free"].value)
        if free != self.depth - held:
            self.error(f"settled with wr_free {free}, {held} words held")
        return held

    async def fill(self):
        """Stop the read side and offer words until well past full."""
        await self.settle()
        self.take_rate = 0.0
        self.write_rate = 1.0
        await self.slow_cycles(self.depth + 12)
        self.write_rate = 0.0
        held = await self.settle()
        if held != self.depth:
            self.error(f"held {held} words after filling, expected {self.depth}")
        if int(self.signal["wr_full"].value) != 1:
            self.error("wr_full low after filling")

    async def empty_start(self):
        """Start an emptying at the next read edge."""
        self.rd_start_now = True
        await FallingEdge(self.signal["rd_clk"])
        await FallingEdge(self.signal["rd_clk"])

    async def wait_for(self, condition, what):
        """Wait for condition, failing the test after a cycle limit."""
        for _ in range(WAIT_LIMIT):
            if condition():
                return
            await self.slow_cycles(1)
        self.error(f"no {what} within {WAIT_LIMIT} cycles")
        raise AssertionError(f"{self.name}: no {what} within {WAIT_LIMIT} cycles")

    async def wait_emptied(self):
        await self.wait_for(lambda: not (self.emptying or self.rd_start_now),
                            "end of the emptying")

    async def reset_both(self, write_cycles, read_cycles):
        """Assert both resets together and release each after its own number of cycles."""
        self.signal["wr_rst_n"].value = 0
        self.signal["rd_rst_n"].value = 0
        self.rd_reset_time = now_ps()
        self.wr_in_reset = True
        self.rd_in_reset = True
        self.resets += 1
        for index in list(self.words):
            self.words.pop(index)
        self.head = self.written
        self.boundary = self.written
        self.emptying = False
        self.blind = False
        self.check_gate.value = 1
        self.first_write = True
        self.rd_start_after_release = self.rng.random() < 0.5

        async def release(side, cycles):
            for _ in range(cycles):
                await FallingEdge(self.signal[f"{side}_clk"])
            setattr(self, f"{side}_release", True)

        await Combine(cocotb.start_soon(release("wr", write_cycles)),
                      cocotb.start_soon(release("rd", read_cycles)))
        while self.wr_in_reset or self.rd_in_reset:
            await self.slow_cycles(1)
        self.first_write = False
        self.rd_start_after_release = False

    async def reset_read(self, cycles):
        """Reset the read side alone and empty the FIFO in the first cycle after it."""
        self.signal["rd_rst_n"].value = 0
        self.rd_reset_time = now_ps()
        self.rd_in_reset = True
        self.resets += 1
        self.blind = True
        self.emptying = False
        self.check_gate.value = 0
        self.rd_start_after_release = True
        for _ in range(cycles):
            await FallingEdge(self.signal["rd_clk"])
        self.rd_release = True
        while self.rd_in_reset:
            await FallingEdge(self.signal["rd_clk"])
        self.rd_start_after_release = False
        await self.wait_emptied()

    async def reset_write(self, cycles, start_in_reset):
        """Reset the write side alone and empty the FIFO from the read side."""
        self.signal["wr_rst_n"].value = 0
        self.wr_in_reset = True
        self.resets += 1
        self.blind = True
        self.emptying = False
        self.check_gate.value = 0
        self.first_write = True
        for cycle in range(cycles):
            await FallingEdge(self.signal["wr_clk"])
            if start_in_reset and cycle == cycles // 2:
                self.rd_start_now = True
        self.wr_release = True
        while self.wr_in_reset:
            await FallingEdge(self.signal["wr_clk"])
        self.first_write = False
        if not start_in_reset:
            await self.empty_start()
        await self.wait_emptied()


def make_benches(dut, test_seed):
    return [FifoBench(dut, prefix, depth_log2, SEED + test_seed * 10 + index)
            for index, (prefix, depth_log2) in enumerate(FIFOS)]


async def start_all(dut, benches):
    dut.tb_clocks_on.value = 1
    await Combine(*[cocotb.start_soon(bench.start()) for bench in benches])


async def run_all(benches, scenario):
    await Combine(*[cocotb.start_soon(scenario(bench)) for bench in benches])


@cocotb.test()
async def fifo_traffic(dut):
    """Random write valid and read take at every clock pairing"""
    benches = make_benches(dut, 1)
    await start_all(dut, benches)

    async def scenario(bench):
        for name, write_period, read_period in PAIRINGS:
            await bench.settle()
            await bench.set_clocks(write_period, read_period)
            for write_rate, take_rate in ((0.5, 0.5), (0.9, 0.4), (0.3, 0.9), (1.0, 1.0),
                                    (bench.rng.random(), bench.rng.random())):
                await bench.traffic(120, write_rate, take_rate)
                await bench.settle()
            progress(f"{bench.name} {name}: {bench.accepted} accepted, {bench.taken} taken")
        bench.finish("fifo_traffic")

    await run_all(benches, scenario)


@cocotb.test()
async def fifo_full_and_empty(dut):
    """Fill past full with drops, drain to empty, and run at the full and empty edges"""
    benches = make_benches(dut, 2)
    await start_all(dut, benches)

    async def scenario(bench):
        for name, write_period, read_period in PAIRINGS:
            await bench.settle()
            await bench.set_clocks(write_period, read_period)
            await bench.fill()
            await bench.traffic(bench.depth + 10, 0.0, 1.0)
            await bench.settle()

            # Hold the FIFO near full, then near empty
            await bench.fill()
            await bench.traffic(150, 1.0, 0.25)
            await bench.traffic(150, 0.2, 1.0)
            await bench.traffic(150, 1.0, 1.0)
            await bench.settle()
            progress(f"{bench.name} {name}: {bench.dropped} dropped while full")
        assert bench.dropped > 0, f"{bench.name}: no word was offered while full"
        bench.finish("fifo_full_and_empty")

    await run_all(benches, scenario)


@cocotb.test()
async def fifo_emptying(dut):
    """Emptying started from the read side in mid-traffic, at full and back to back"""
    benches = make_benches(dut, 3)
    await start_all(dut, benches)

    async def scenario(bench):
        for name, write_period, read_period in PAIRINGS:
            await bench.settle()
            await bench.set_clocks(write_period, read_period)

            # Start in mid-traffic at random edges
            await bench.traffic(300, 0.7, 0.5, start_rate=0.02)
            await bench.settle()

            # Start at full, then at empty
            await bench.fill()
            await bench.empty_start()
            await bench.wait_emptied()
            await bench.settle()
            await bench.empty_start()
            await bench.wait_emptied()

            # Start back to back and during an emptying, with words offered throughout
            bench.write_rate = 0.8
            bench.take_rate = 0.5
            for gap in (1, 2, 3, 5, 8):
                await bench.slow_cycles(6)
                bench.rd_start_now = True
                for _ in range(gap):
                    await FallingEdge(bench.signal["rd_clk"])
                bench.rd_start_now = True
                await bench.wait_emptied()
            await bench.settle()
            progress(f"{bench.name} {name}: {bench.emptyings} emptyings, "
                     f"{bench.emptied} words emptied")
        bench.finish("fifo_emptying")

    await run_all(benches, scenario)


@cocotb.test()
async def fifo_resets(dut):
    """Reset of each side alone and of both in mid-traffic, with an access right after"""
    benches = make_benches(dut, 4)
    await start_all(dut, benches)

    async def scenario(bench):
        for name, write_period, read_period in PAIRINGS:
            await bench.settle()
            await bench.set_clocks(write_period, read_period)
            for round_index in range(3):
                await bench.traffic(40, 0.7, 0.6)
                bench.write_rate = 0.7
                bench.take_rate = 0.6

                # Both sides together, released in either order
                write_cycles, read_cycles = bench.rng.randint(1, 5), bench.rng.randint(1, 5)
                if round_index == 0:
                    write_cycles, read_cycles = 1, 4
                elif round_index == 1:
                    write_cycles, read_cycles = 4, 1
                bench.step = f"{name}, both reset in round {round_index}"
                await bench.reset_both(write_cycles, read_cycles)
                await bench.traffic(40, 0.7, 0.6)
                await bench.settle()

                # Read side alone
                await bench.traffic(40, 0.8, 0.5)
                bench.write_rate = 0.8
                bench.step = f"{name}, read reset in round {round_index}"
                await bench.reset_read(bench.rng.randint(1, 5))
                await bench.traffic(40, 0.7, 0.6)
                await bench.settle()

                # Write side alone, emptied after the reset or during it
                await bench.traffic(40, 0.8, 0.5)
                bench.step = f"{name}, write reset in round {round_index}"
                await bench.reset_write(bench.rng.randint(2, 6), round_index == 1)
                await bench.traffic(40, 0.7, 0.6)
                await bench.settle()
            progress(f"{bench.name} {name}: {bench.resets} resets")
        bench.finish("fifo_resets")

    await run_all(benches, scenario)


# Runs

_results = {}


def run_results(verilator_seed=None, run_name="all"):
    """Run every test in one simulation and keep the verdicts."""
    if run_name in _results:
        return _results[run_name]
    rtl = REPO_ROOT / "rtl"
    here = REPO_ROOT / "dv" / "units" / "async_fifo"
    build_name = "tb_async_fifo"
    start = time.time()
    outcome = "passed"

    # Compile without C++ optimization, because the simulation takes seconds
    try:
        run_cocotb(
            "tb_async_fifo",
            [
                rtl / "tech" / "bdf_sync.v",
                rtl / "bdf_async_fifo.v",
                rtl / "sva" / "bdf_async_fifo_checker.sv",
                here / "bdf_async_fifo_bind.sv",
                here / "tb_async_fifo.v",
            ],
            __name__,
            includes=[rtl / "include"],
            parameters={"WIDTH": WIDTH, "RX_DEPTH_LOG2": FIFOS[0][1],
                        "TX_DEPTH_LOG2": FIFOS[1][1]},
            build_name=build_name,
            testcase=TESTS,
            run_name=run_name,
            build_args=UNOPTIMIZED_BUILD_ARGS,
            verilator_seed=verilator_seed,
        )
    except (AssertionError, SystemExit, RuntimeError) as error:
        outcome = f"ended with {error!r}"
    results = results_since(sim_dir("verilator", __name__, build_name, run_name), start)
    progress(f"{run_name}: simulation {outcome} after {time.time() - start:.0f} s")
    _results[run_name] = (results, outcome)
    return _results[run_name]


def cases():
    for name in TESTS:
        marks = [pytest.mark.xdist_group("async_fifo")]
        reason = KNOWN_FAILURES.get(name)
        if reason:
            marks.append(pytest.mark.xfail(strict=True, reason=reason))
        yield pytest.param(name, id=name, marks=marks)


@pytest.mark.parametrize("name", list(cases()))
def test_bdf_async_fifo(name):
    results, outcome = run_results()
    assert name in results, f"{name} has no result, the simulation {outcome}"
    assert results[name] is None, f"{name}: {results[name]}"


def test_bdf_async_fifo_second_seed():
    results, outcome = run_results(verilator_seed=731508417, run_name="second_seed")
    for name in TESTS:
        assert name in results, f"{name} has no result, the simulation {outcome}"
        assert results[name] is None, f"{name}: {results[name]}"
