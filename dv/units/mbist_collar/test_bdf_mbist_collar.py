"""Memory BIST collar test"""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dv.common.runner import REPO_ROOT, run_cocotb
from dv.model.mbist_bira import BiraModel

CLOCK_PERIOD_NS = 16
SEED = 20250817
RANDOM_SESSIONS = 40

OP_NOP = 0
OP_WRITE = 1
OP_READ = 2
OP_PASS_START = 3
OP_PASS_END = 4
OP_CAPTURE = 5
OP_SHIFT = 6
OP_UPDATE = 7

PASS_TEST = 0
PASS_VERIFY = 1

STATUS_NOT_TESTED = 0
STATUS_PASSED = 1
STATUS_REPAIRED = 2
STATUS_UNREPAIRABLE = 3
STATUS_FAILED_REPAIR = 4
STATUS_FAILED = 5

DRAIN_CYCLES = 8
RESOLVE_CYCLES = 16
SEGMENT_BITS = 256
FAIL_COUNT_MAX = 0xFFFF

# Elements as (direction, operations), direction +1 up and -1 down, operations (kind, data)
ALGORITHMS = {
    "MATS+": [
        (1, [("w", 0)]),
        (1, [("r", 0), ("w", 1)]),
        (-1, [("r", 1), ("w", 0)]),
    ],
    "March C-": [
        (1, [("w", 0)]),
        (1, [("r", 0), ("w", 1)]),
        (1, [("r", 1), ("w", 0)]),
        (-1, [("r", 0), ("w", 1)]),
        (-1, [("r", 1), ("w", 0)]),
        (1, [("r", 0)]),
    ],
}

# Configurations: bus address, address, data width, column mux, read latency, spares
CONFIGS = {
    "s0c0": dict(BUS_ADDR_WIDTH=4, ADDR_WIDTH=4, DATA_WIDTH=4, COL_MUX=1, READ_LATENCY=1,
                 SPARE_ROWS=0, SPARE_COLS=0),
    "s1c1": dict(BUS_ADDR_WIDTH=7, ADDR_WIDTH=6, DATA_WIDTH=8, COL_MUX=2, READ_LATENCY=2,
                 SPARE_ROWS=1, SPARE_COLS=1),
    "s1c2": dict(BUS_ADDR_WIDTH=5, ADDR_WIDTH=5, DATA_WIDTH=16, COL_MUX=4, READ_LATENCY=1,
                 SPARE_ROWS=1, SPARE_COLS=2),
    "s2c1": dict(BUS_ADDR_WIDTH=6, ADDR_WIDTH=6, DATA_WIDTH=37, COL_MUX=1, READ_LATENCY=2,
                 SPARE_ROWS=2, SPARE_COLS=1),
    "s4c2": dict(BUS_ADDR_WIDTH=8, ADDR_WIDTH=7, DATA_WIDTH=128, COL_MUX=8, READ_LATENCY=2,
                 SPARE_ROWS=4, SPARE_COLS=2),
    "deep": dict(BUS_ADDR_WIDTH=12, ADDR_WIDTH=12, DATA_WIDTH=4, COL_MUX=2, READ_LATENCY=1,
                 SPARE_ROWS=0, SPARE_COLS=0),
}

# Deep enough for a pass of more than 65535 fails
SATURATION_CONFIGS = ("deep",)


def progress(message):
    print(f"[mbist_collar] {message}", flush=True)


# Window layout

def pack_repair(rows, cols):
    """Repair word of 96 bits from spare lists that hold a number or None."""
    word = 0
    for index, row in enumerate(rows):
        if row is not None:
            word |= (row << (16 * index)) | (1 << (80 + index))
    for index, bit in enumerate(cols):
        if bit is not None:
            word |= (bit << (64 + 8 * index)) | (1 << (84 + index))
    return word


def unpack_words(bits):
    return [sum(bits[32 * word + index] << index for index in range(32)) for word in range(8)]


class Expected:
    """What a window must show, from the bench's memory and the allocation model."""

    def __init__(self, params):
        self.status = STATUS_NOT_TESTED
        self.fail_count = 0
        self.log = 0
        self.shadow = ([None] * params["SPARE_ROWS"], [None] * params["SPARE_COLS"])
        self.applied = ([None] * params["SPARE_ROWS"], [None] * params["SPARE_COLS"])

    def words(self):
        return [
            self.status | (self.fail_count << 16),
            self.log,
        ] + split_repair(pack_repair(*self.shadow)) + split_repair(pack_repair(*self.applied))


def split_repair(value):
    return [(value >> (32 * word)) & 0xFFFF_FFFF for word in range(3)]


class CollarBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.params = {name: int(value) for name, value in
                       (item.split("=") for item in cocotb.plusargs["collar"].split(","))}
        params = self.params
        self.bus_depth = 1 << params["BUS_ADDR_WIDTH"]
        self.depth = 1 << params["ADDR_WIDTH"]
        self.width = params["DATA_WIDTH"]
        self.mux = params["COL_MUX"]
        self.mux_width = self.mux.bit_length() - 1
        self.row_width = params["ADDR_WIDTH"] - self.mux_width
        self.bit_width = (self.width - 1).bit_length()
        self.spare_rows = params["SPARE_ROWS"]
        self.spare_cols = params["SPARE_COLS"]
        self.faults = {}
        self.expected = Expected(params)
        self.cycle = 0

    # Bus driving, one operation per cycle

    def idle(self):
        dut = self.dut
        dut.cmd_op.value = OP_NOP
        dut.cmd_addr.value = 0
        dut.cmd_data.value = 0
        dut.cmd_background.value = 0
        dut.cmd_element.value = 0
        dut.cmd_pass.value = 0
        dut.cmd_repair.value = 0

    async def op(self, code, addr=0, data=0, background=0, element=0, pass_kind=0, repair=0):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut
        if code == OP_NOP:
            self.idle()
            return
        dut.cmd_op.value = code
        dut.cmd_addr.value = addr
        dut.cmd_data.value = data
        dut.cmd_background.value = background
        dut.cmd_element.value = element
        dut.cmd_pass.value = pass_kind
        dut.cmd_repair.value = repair

    async def nops(self, count):
        for _ in range(count):
            await self.op(OP_NOP)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.test_en.value = 0
        dut.sel.value = 0
        dut.chain_si.value = 0
        dut.func_ce.value = 0
        dut.func_we.value = 0
        dut.func_addr.value = 0
        dut.func_wdata.value = 0
        dut.fault_we.value = 0
        dut.fault_addr.value = 0
        dut.fault_mask.value = 0
        dut.fault_value.value = 0
        self.idle()
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
        await Timer(1, unit="ns")
        dut.tb_clocks_on.value = 1
        await self.nops(3)
        dut.rst_n.value = 1
        await self.nops(2)

    async def cold_reset(self):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await self.nops(2)
        self.dut.rst_n.value = 1
        await self.nops(1)
        self.expected = Expected(self.params)

    # Faults of the bench memory

    async def set_faults(self, faults):
        """Program stuck cells, a dict of address to (mask, value)."""
        dut = self.dut
        for address in range(self.depth):
            mask, value = faults.get(address, (0, 0))
            await RisingEdge(dut.clk)
            dut.fault_we.value = 1
            dut.fault_addr.value = address
            dut.fault_mask.value = mask
            dut.fault_value.value = value
        await RisingEdge(dut.clk)
        dut.fault_we.value = 0
        self.faults = {address: entry for address, entry in faults.items() if entry[0]}

    def random_faults(self, faults=None, groups=None):
        """Add random groups of stuck cells to a copy of faults."""
        rng = self.rng
        faults = dict(faults or {})
        rows = self.depth >> self.mux_width

        def stick(address, bit):
            mask, value = faults.get(address, (0, 0))
            faults[address] = (mask | (1 << bit), value | (rng.getrandbits(1) << bit))

        if groups is None:
            groups = rng.randint(0, max(1, self.spare_rows + self.spare_cols))
        for _ in range(groups):
            kind = rng.choice(("cell", "cell", "word", "row", "column", "bitline", "scatter"))
            if kind == "cell":
                stick(rng.randrange(self.depth), rng.randrange(self.width))
            elif kind == "word":
                address = rng.randrange(self.depth)
                for bit in rng.sample(range(self.width), min(self.width, rng.randint(2, 4))):
                    stick(address, bit)
            elif kind == "row":
                row = rng.randrange(rows)
                for position in range(self.mux):
                    address = (row << self.mux_width) | position
                    for bit in rng.sample(range(self.width), rng.randint(1, min(self.width, 6))):
                        stick(address, bit)
            elif kind == "column":
                bit = rng.randrange(self.width)
                for address in range(self.depth):
                    if rng.random() < 0.25:
                        stick(address, bit)
            elif kind == "bitline":
                bit = rng.randrange(self.width)
                position = rng.randrange(self.mux)
                for row in range(rows):
                    stick((row << self.mux_width) | position, bit)
            else:
                # Single cells on a few bits in different rows fill the pending table
                bits = rng.sample(range(self.width), min(self.width, rng.randint(1, 3)))
                count = rng.randint(2, 2 * self.spare_rows + 2)
                for row in rng.sample(range(rows), min(rows, count)):
                    address = (row << self.mux_width) | rng.randrange(self.mux)
                    stick(address, rng.choice(bits))
        return faults

    # Reference of the memory contents

    def background_word(self, background, address):
        row = address >> self.mux_width
        position = address & (self.mux - 1)
        word = 0
        for bit in range(self.width):
            column = bit * self.mux + position
            value = (0, (row + column) % 2, row % 2, column % 2)[background]
            word |= value << bit
        return word

    def fail_bits(self, address, expected, applied):
        """Bits of a read that differ from expected, with stuck cells behind the repair."""
        mask, value = self.faults.get(address, (0, 0))
        rows, cols = applied
        if (address >> self.mux_width) in [row for row in rows if row is not None]:
            return 0
        for bit in cols:
            if bit is not None:
                mask &= ~(1 << bit)
        return (value ^ expected) & mask

    # Passes

    def pass_ops(self, algorithm, backgrounds):
        for background in backgrounds:
            for element, (direction, operations) in enumerate(ALGORITHMS[algorithm]):
                addresses = range(self.bus_depth)
                if direction < 0:
                    addresses = reversed(addresses)
                for address in addresses:
                    for kind, data in operations:
                        yield kind, address, data, background, element

    async def run_pass(self, pass_kind, repair, algorithm, backgrounds):
        """Run one pass and return its fails in order, as (address, bits, element, background)."""
        applied = self.expected.applied
        fails = []
        await self.op(OP_PASS_START, pass_kind=pass_kind, repair=repair)
        for kind, address, data, background, element in self.pass_ops(algorithm, backgrounds):
            code = OP_WRITE if kind == "w" else OP_READ
            await self.op(code, address, data, background, element, pass_kind, repair)
            if kind == "r" and address < self.depth:
                expected = self.background_word(background, address)
                if data:
                    expected ^= (1 << self.width) - 1
                bits = self.fail_bits(address, expected, applied)
                if bits:
                    fails.append((address, bits, element, background))
        await self.nops(DRAIN_CYCLES)
        await self.op(OP_PASS_END, pass_kind=pass_kind, repair=repair)
        await self.nops(RESOLVE_CYCLES)
        return fails

    def expect_test_pass(self, fails, repair):
        expected = self.expected
        expected.fail_count = min(len(fails), FAIL_COUNT_MAX)
        expected.log = 0
        if fails:
            address, bits, element, background = fails[0]
            lowest = (bits & -bits).bit_length() - 1
            expected.log = (1 << 31) | address | (lowest << 16) | (element << 24) | (background << 28)
        rows, cols = expected.applied
        if not repair:
            expected.shadow = (list(rows), list(cols))
            expected.status = STATUS_FAILED if fails else STATUS_PASSED
            return None
        model = BiraModel(self.spare_rows, self.spare_cols)
        model.load(list(rows), list(cols))
        for address, bits, _, _ in fails:
            model.fail(address >> self.mux_width, bits)
        model.resolve()
        expected.shadow = (list(model.row_spares), list(model.col_spares))
        expected.applied = (list(model.row_spares), list(model.col_spares))
        if not fails:
            expected.status = STATUS_PASSED
        elif model.overflow:
            expected.status = STATUS_UNREPAIRABLE
        else:
            expected.status = STATUS_REPAIRED
        return model

    async def session(self, repair, algorithm, backgrounds, late_faults=None):
        """A test session, with its verify pass when it repairs.

        late_faults, when given, replace the faults between the passes, as a cell that
        fails only after the test pass would.
        """
        fails = await self.run_pass(PASS_TEST, repair, algorithm, backgrounds)
        model = self.expect_test_pass(fails, repair)
        verify_fails = []
        if repair:
            if late_faults is not None:
                await self.set_faults(late_faults)
            verify_fails = await self.run_pass(PASS_VERIFY, 0, algorithm, backgrounds)
            if verify_fails and self.expected.status in (STATUS_PASSED, STATUS_REPAIRED):
                self.expected.status = STATUS_FAILED_REPAIR
        return fails, verify_fails, model

    async def low_phase(self):
        """Wait until the lockup latch and the read data have settled in the low phase."""
        await FallingEdge(self.dut.clk)
        await Timer(1, unit="ns")

    # Result chain

    async def shift_chain(self, bits_in):
        """Shift 256 bits through the segment and return the bits that leave it."""
        dut = self.dut
        bits_out = []
        for step in range(SEGMENT_BITS + 1):
            await self.op(OP_SHIFT if step < SEGMENT_BITS else OP_NOP)
            if step > 0:
                dut.chain_si.value = bits_in[step - 1]
                await self.low_phase()
                bits_out.append(int(dut.chain_so.value))
        await RisingEdge(dut.clk)
        dut.chain_si.value = 0
        self.idle()
        return bits_out

    async def read_window(self):
        await self.op(OP_CAPTURE)
        await self.nops(2)
        return unpack_words(await self.shift_chain([0] * SEGMENT_BITS))

    async def check_window(self, label):
        words = await self.read_window()
        want = self.expected.words()
        names = ("status", "first fail", "shadow rows lo", "shadow rows hi", "shadow cols",
                 "applied rows lo", "applied rows hi", "applied cols")
        problems = [f"{label}: {names[index]} {words[index]:#010x}, expected {want[index]:#010x}"
                    for index in range(8) if words[index] != want[index]]
        for line in problems:
            self.dut._log.error(line)
        assert not problems, f"{label}: window differs from the model"
        return words

    async def update(self, rows, cols, garbage=True):
        """Load the repair registers through the chain with UPDATE."""
        rng = self.rng
        word = pack_repair(rows, cols)
        if garbage:
            # Bits outside every field, above the widths and of unused spares are ignored
            for index in range(4):
                word |= rng.getrandbits(16 - self.row_width) << (16 * index + self.row_width)
            for index in range(self.spare_rows, 4):
                word |= rng.getrandbits(1) << (80 + index)
            for index in range(self.spare_cols, 2):
                word |= rng.getrandbits(1) << (84 + index)
            for index, row in enumerate(rows):
                if row is None:
                    word |= rng.getrandbits(self.row_width) << (16 * index)
            for index in range(len(cols), self.spare_cols):
                word |= rng.getrandbits(self.bit_width) << (64 + 8 * index)
            word |= rng.getrandbits(1) << 71 | rng.getrandbits(1) << 79
            word |= rng.getrandbits(10) << 86
        segment = [0] * (5 * 32) + [(word >> index) & 1 for index in range(96)]
        await self.shift_chain(segment)
        await self.op(OP_UPDATE)
        await self.nops(2)
        self.expected.status = STATUS_NOT_TESTED
        self.expected.fail_count = 0
        self.expected.log = 0
        spares = (list(rows) + [None] * 4)[: self.spare_rows], (list(cols) + [None] * 2)[: self.spare_cols]
        self.expected.shadow = (list(spares[0]), list(spares[1]))
        self.expected.applied = (list(spares[0]), list(spares[1]))

    # Mission mode

    async def functional_check(self, expect_clean):
        """Write and read every word through the functional port with test_en low."""
        dut = self.dut
        rng = self.rng
        await RisingEdge(dut.clk)
        dut.test_en.value = 0
        words = [rng.getrandbits(self.width) for _ in range(self.depth)]
        for address, word in enumerate(words):
            await RisingEdge(dut.clk)
            dut.func_ce.value = 1
            dut.func_we.value = 1
            dut.func_addr.value = address
            dut.func_wdata.value = word
        mismatches = 0
        latency = self.params["READ_LATENCY"]
        pending = []
        for address in list(range(self.depth)) + [None] * latency:
            await RisingEdge(dut.clk)
            if address is None:
                dut.func_ce.value = 0
            else:
                dut.func_we.value = 0
                dut.func_addr.value = address
            pending.append(address)
            if len(pending) > latency:
                read_address = pending.pop(0)
                await self.low_phase()
                if read_address is not None:
                    value = int(dut.func_rdata.value)
                    want = words[read_address]
                    if value != want:
                        mismatches += 1
                        if expect_clean:
                            dut._log.error(f"word {read_address}: read {value:#x}, wrote {want:#x}")
        await RisingEdge(dut.clk)
        dut.func_ce.value = 0
        dut.test_en.value = 1
        await self.nops(2)
        return mismatches


def describe_spares(spares):
    rows, cols = spares
    return f"rows {rows}, columns {cols}"


@cocotb.test()
async def collar_random_repair(dut):
    """Random fault maps through test and repair sessions, checked against the model."""
    rng = random.Random(SEED)
    bench = CollarBench(dut, rng)
    await bench.start()
    dut.test_en.value = 1
    dut.sel.value = 1
    progress(f"configuration {bench.params}")

    counts = {"passed": 0, "repaired": 0, "unrepairable": 0, "failed": 0, "failed after repair": 0,
              "loads": 0, "resets": 0}
    faults = {}
    for index in range(RANDOM_SESSIONS):
        # Start over, load a repair, or let the same memory grow new faults
        choice = rng.random()
        if choice < 0.25:
            await bench.cold_reset()
            counts["resets"] += 1
            faults = bench.random_faults()
        elif choice < 0.4 and (bench.spare_rows or bench.spare_cols):
            rows = rng.sample(range(1 << bench.row_width), rng.randint(0, bench.spare_rows))
            cols = rng.sample(range(bench.width), rng.randint(0, bench.spare_cols))
            rows = [row if rng.random() < 0.8 else None for row in rows]
            await bench.update(rows, cols)
            counts["loads"] += 1
            await bench.check_window(f"session {index}, repair load")
            faults = bench.random_faults(groups=rng.randint(0, 2))
        else:
            faults = bench.random_faults(faults, groups=rng.randint(0, 1))
        await bench.set_faults(faults)

        repair = rng.random() < 0.8
        late_faults = None
        if repair and rng.random() < 0.2:
            late_faults = bench.random_faults(faults, groups=1)
        algorithm = rng.choice(list(ALGORITHMS))
        backgrounds = sorted(rng.sample(range(4), rng.randint(1, 4)))
        fails, verify_fails, model = await bench.session(repair, algorithm, backgrounds, late_faults)
        await bench.check_window(f"session {index}")
        if late_faults is not None:
            faults = late_faults
        status = bench.expected.status
        counts[{1: "passed", 2: "repaired", 3: "unrepairable", 4: "failed after repair"}.get(
            status, "failed")] += 1
        progress(
            f"session {index}: {algorithm} backgrounds {backgrounds}, "
            f"{'repair' if repair else 'no repair'}, {len(faults)} faulty words"
            f"{', new faults before verify' if late_faults is not None else ''}, "
            f"{len(fails)} fails, {len(verify_fails)} after repair, status {status}, "
            f"{describe_spares(bench.expected.applied)}"
            + (", overflow" if model is not None and model.overflow else "")
        )

        # A repaired memory works in mission mode
        if status in (STATUS_PASSED, STATUS_REPAIRED) and rng.random() < 0.4:
            mismatches = await bench.functional_check(expect_clean=True)
            assert mismatches == 0, f"session {index}: {mismatches} words wrong in mission mode"
            progress(f"session {index}: mission-mode write and read of every word clean")

    progress(f"done: {counts}")


@cocotb.test()
async def collar_deselected(dut):
    """A collar without sel ignores the passes and still shifts its segment."""
    rng = random.Random(SEED + 1)
    bench = CollarBench(dut, rng)
    await bench.start()
    dut.test_en.value = 1

    # Give the collar a result first
    dut.sel.value = 1
    faults = bench.random_faults()
    await bench.set_faults(faults)
    await bench.session(True, "MATS+", [0, 1])
    await bench.check_window("selected session")

    # Run another session unselected, with every word faulty
    dut.sel.value = 0
    await bench.set_faults({address: ((1 << bench.width) - 1, 0) for address in range(bench.depth)})
    await bench.run_pass(PASS_TEST, 1, "MATS+", [1])
    await bench.run_pass(PASS_VERIFY, 0, "MATS+", [1])
    await bench.op(OP_CAPTURE)
    await bench.op(OP_UPDATE)
    await bench.nops(2)

    # The segment still holds the zeros shifted in after the last capture, and passes bits
    pattern = [rng.getrandbits(1) for _ in range(SEGMENT_BITS)]
    first = await bench.shift_chain(pattern)
    second = await bench.shift_chain([0] * SEGMENT_BITS)
    assert first == [0] * SEGMENT_BITS, "an unselected collar changed its segment"
    assert second == pattern, "an unselected collar did not pass the chain along"
    progress("unselected collar kept its window and passed 256 bits along")

    # Selected again, the window is unchanged
    dut.sel.value = 1
    await bench.check_window("reselected")


@cocotb.test()
async def collar_functional_port(dut):
    """Mission mode passes the functional port, test mode isolates it."""
    rng = random.Random(SEED + 2)
    bench = CollarBench(dut, rng)
    await bench.start()
    await bench.set_faults({})
    mismatches = await bench.functional_check(expect_clean=True)
    assert mismatches == 0, f"{mismatches} words wrong through the functional port"
    progress("mission mode: every word written and read back")

    # In test mode functional accesses reach nothing, and func_rdata stays zero
    dut.test_en.value = 1
    dut.sel.value = 0
    for _ in range(64):
        await RisingEdge(dut.clk)
        dut.func_ce.value = rng.getrandbits(1)
        dut.func_we.value = rng.getrandbits(1)
        dut.func_addr.value = rng.randrange(bench.depth)
        dut.func_wdata.value = rng.getrandbits(bench.width)
        await bench.low_phase()
        assert int(dut.func_rdata.value) == 0, "func_rdata is not zero in test mode"
    progress("test mode: functional port isolated, func_rdata zero")


@cocotb.test()
async def collar_repair_kept(dut):
    """A loaded repair stays in use through a test with repair and a new fault."""
    rng = random.Random(SEED + 3)
    bench = CollarBench(dut, rng)
    assert bench.spare_rows, "the test needs a spare row"
    await bench.start()
    dut.test_en.value = 1
    dut.sel.value = 1
    rows_total = 1 << bench.row_width
    fused = rng.randrange(rows_total)
    await bench.update([fused], [])
    await bench.check_window("repair load")

    # The fused row is bad, and a new row fails too
    other = (fused + 1 + rng.randrange(rows_total - 1)) % rows_total
    all_bits = (1 << bench.width) - 1
    faults = {}
    for row in (fused, other):
        for position in range(bench.mux):
            faults[(row << bench.mux_width) | position] = (all_bits, 0)
    await bench.set_faults(faults)
    await bench.session(True, "MATS+", [0])
    words = await bench.check_window("test with repair after the load")
    rows, _ = bench.expected.applied
    assert fused in rows, "the loaded spare row was dropped"
    progress(f"fused row {fused} kept, {describe_spares(bench.expected.applied)}, "
             f"status word {words[0]:#x}")


@cocotb.test()
async def collar_review_map(dut):
    """Two stuck bit lines and a stuck row, repairable with one row and two columns."""
    rng = random.Random(SEED + 4)
    bench = CollarBench(dut, rng)
    assert (bench.spare_rows, bench.spare_cols) == (1, 2) and bench.width >= 10, \
        "the map needs one spare row, two spare columns and ten bits"
    await bench.start()
    dut.test_en.value = 1
    dut.sel.value = 1
    rows_total = bench.depth >> bench.mux_width
    stuck_row = rows_total - 3
    all_bits = (1 << bench.width) - 1
    faults = {}
    for address in range(bench.depth):
        mask = (1 << 3) | (1 << 9)
        if address >> bench.mux_width == stuck_row:
            mask = all_bits
        faults[address] = (mask, 0)
    await bench.set_faults(faults)
    await bench.session(True, "March C-", [0, 1])
    await bench.check_window("bit lines 3 and 9 and one row stuck")
    assert bench.expected.status == STATUS_REPAIRED, "the map is repairable but was not repaired"
    mismatches = await bench.functional_check(expect_clean=True)
    assert mismatches == 0, f"{mismatches} words wrong in mission mode after the repair"
    progress(f"row {stuck_row} and bit lines 3 and 9 repaired, "
             f"{describe_spares(bench.expected.applied)}")


@cocotb.test()
async def collar_fail_count_saturates(dut):
    """A pass with more than 65535 fails counts to 65535 and logs its first fail."""
    rng = random.Random(SEED + 5)
    bench = CollarBench(dut, rng)
    await bench.start()
    dut.test_en.value = 1
    dut.sel.value = 1
    all_bits = (1 << bench.width) - 1
    await bench.set_faults(
        {address: (all_bits, rng.getrandbits(bench.width)) for address in range(bench.depth)}
    )
    fails, _, _ = await bench.session(False, "March C-", [0, 1, 2, 3])
    assert len(fails) > FAIL_COUNT_MAX, f"only {len(fails)} fails, the pass is too short"
    await bench.check_window("every cell stuck")
    progress(f"{len(fails)} fails counted as {bench.expected.fail_count}")


@cocotb.test()
async def collar_resolution_overflow(dut):
    """More pending rows than spares, so the resolution at PASS_END runs out of spares."""
    rng = random.Random(SEED + 6)
    bench = CollarBench(dut, rng)
    rows_total = bench.depth >> bench.mux_width
    count = bench.spare_rows + bench.spare_cols + 1
    assert bench.spare_rows >= 2 and bench.spare_cols >= 1 and bench.width >= count, \
        "the map needs two spare rows, a spare column and a bit per failing row"
    await bench.start()
    dut.test_en.value = 1
    dut.sel.value = 1

    # Stick one cell at 1 per row, each on its own bit, so MATS+ fails once per row
    rows = sorted(rng.sample(range(rows_total), count))
    faults = {}
    for bit, row in enumerate(rows):
        address = (row << bench.mux_width) | rng.randrange(bench.mux)
        faults[address] = (1 << bit, 1 << bit)
    await bench.set_faults(faults)
    fails, _, model = await bench.session(True, "MATS+", [0])

    # Check that the model overflows in the resolution only
    during = BiraModel(bench.spare_rows, bench.spare_cols)
    for address, bits, _, _ in fails:
        during.fail(address >> bench.mux_width, bits)
    assert not during.overflow, "the map overflows during the pass"
    assert model.overflow, "the map does not overflow in the resolution"
    await bench.check_window(f"{count} single-cell rows")
    assert bench.expected.status == STATUS_UNREPAIRABLE
    progress(f"rows {rows} pending, resolution overflow, "
             f"{describe_spares(bench.expected.applied)}")


def collar_tests(name, params):
    """Tests that apply to a configuration."""
    if name in SATURATION_CONFIGS:
        return ["collar_fail_count_saturates"]
    tests = ["collar_random_repair", "collar_deselected", "collar_functional_port"]
    if params["SPARE_ROWS"]:
        tests.append("collar_repair_kept")
    if (params["SPARE_ROWS"], params["SPARE_COLS"]) == (1, 2) and params["DATA_WIDTH"] >= 10:
        tests.append("collar_review_map")
    if params["SPARE_ROWS"] >= 2 and params["SPARE_COLS"] >= 1:
        tests.append("collar_resolution_overflow")
    return tests


def run_collar(name, **kwargs):
    params = CONFIGS[name]
    rtl = REPO_ROOT / "rtl"
    run_cocotb(
        "tb_mbist_collar",
        [
            rtl / "tech" / "bdf_lockup_latch.v",
            rtl / "bdf_mbist_bit_count.v",
            rtl / "bdf_mbist_bit_index.v",
            rtl / "bdf_mbist_bira.v",
            rtl / "bdf_mbist_collar.v",
            rtl / "sva" / "bdf_mbist_collar_checker.sv",
            rtl / "sva" / "bdf_mbist_collar_bind.sv",
            rtl / "sva" / "bdf_mbist_cover.sv",
            rtl / "sva" / "bdf_mbist_collar_cover.sv",
            rtl / "sva" / "bdf_mbist_cover_bind.sv",
            REPO_ROOT / "dv" / "units" / "mbist_collar" / "tb_mbist_collar.v",
        ],
        __name__,
        includes=[rtl / "include"],
        parameters=params,
        plusargs=["+collar=" + ",".join(f"{key}={value}" for key, value in params.items())],
        testcase=collar_tests(name, params),
        **kwargs,
    )


# Configurations that run in make regress only, for their compile and run time
REGRESS_CONFIGS = ("s4c2",)


@pytest.mark.parametrize("name", [
    pytest.param(name, marks=[pytest.mark.regress] if name in REGRESS_CONFIGS else [])
    for name in CONFIGS])
def test_bdf_mbist_collar(name):
    run_collar(name)
