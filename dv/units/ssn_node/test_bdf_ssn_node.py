"""Stream node test"""

import random
import time
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from dv.common.runner import REPO_ROOT, results_since, run_cocotb, sim_dir

CLOCK_PERIOD_PS = 16000
SAMPLE_PS = CLOCK_PERIOD_PS * 3 // 4
SEED = 20261221

# The enable passes two flops, and the tester may sync 8 cycles after it changes
ENABLE_EDGES_MIN = 2
ENABLE_EDGES_MAX = 8
SYNC_WAIT_EDGES = 8

TX_DEPTH = 8
RX_DEPTH = 32
MAX_PACKET_CYCLES = 256
REPORTED_ERRORS = 12

MODES = {"receive": (True, False), "transmit": (False, True), "both": (True, True)}

# Builds as (SSN_WIDTH, NUM_CHANNELS)
BUILDS = {
    "w1_c1": (1, 1),
    "w3_c2": (3, 2),
    "w8_c2": (8, 2),
    "w8_c16": (8, 16),
    "w32_c16": (32, 16),
}

TESTS = [
    "node_sync",
    "node_disable_resync",
    "node_reset_midstream",
    "node_overrun",
    "node_full_rate",
    "node_field_positions",
    "node_random_streams",
    "node_disable_strict",
]

# Tests that fail against the design, with the reason, kept as strict expected failures
KNOWN_FAILURES = {}


def progress(message):
    print(f"[ssn_node] {message}", flush=True)


# Reference of the node

class Field:
    """Bit positions of a node's in and out parts in a packet."""

    def __init__(self, width, channels, receive, transmit, packet_cycles, offset):
        self.width = width
        self.channels = channels
        self.receive = receive
        self.transmit = transmit
        self.packet_cycles = packet_cycles
        self.offset = offset
        part = channels + 1
        self.bits = part * (int(receive) + int(transmit))
        self.in_bits = [[] for _ in range(packet_cycles)]
        self.out_bits = [[] for _ in range(packet_cycles)]
        self.out_mask = [0] * packet_cycles
        self.last_in_cycle = None
        self.valid_position = None

        # Place each part bit by bit, valid bit first
        if not self.fits():
            return
        out_start = offset + part if receive else offset
        if receive:
            for index in range(part):
                position = offset + index
                self.in_bits[position // width].append((position % width, index))
            self.last_in_cycle = (offset + channels) // width
            self.valid_position = (offset // width, offset % width)
        if transmit:
            for index in range(part):
                position = out_start + index
                cycle, lane = divmod(position, width)
                self.out_bits[cycle].append((lane, index))
                self.out_mask[cycle] |= 1 << lane

    def fits(self):
        return self.offset + self.bits <= self.packet_cycles * self.width

    @property
    def mode(self):
        for name, flags in MODES.items():
            if flags == (self.receive, self.transmit):
                return name
        return "pass"

    def describe(self):
        return (f"{self.mode}, PACKET_CYCLES {self.packet_cycles}, "
                f"FIELD_OFFSET {self.offset}")


def smallest_packet(width, channels, receive, transmit):
    bits = (channels + 1) * (int(receive) + int(transmit))
    return -(-bits // width)


class NodeModel:
    """Sync, packet position, in-part extraction and out-part insertion."""

    def __init__(self, field):
        self.field = field
        self.in_step = False
        self.position = 0
        self.in_word = 0
        self.out_word = 0
        self.overrun = False

    def reset(self):
        self.in_step = False
        self.overrun = False

    def step(self, process, enabled, data, tx_valid, tx_word):
        """One rising edge: replaced lanes, their values, the received word and the take."""
        field = self.field
        mask = 0
        value = 0
        received = None
        take = False
        if process:
            cycle = self.position

            # Take the head word at cycle 0, zeros when the FIFO is empty
            if field.transmit:
                if cycle == 0:
                    take = bool(tx_valid)
                    self.out_word = (tx_word << 1) | 1 if take else 0
                mask = field.out_mask[cycle]
                for lane, index in field.out_bits[cycle]:
                    value |= ((self.out_word >> index) & 1) << lane

            # Gather the in part and offer it after its last bit
            if field.receive:
                if cycle == 0:
                    self.in_word = 0
                for lane, index in field.in_bits[cycle]:
                    self.in_word |= ((data >> lane) & 1) << index
                if cycle == field.last_in_cycle and self.in_word & 1:
                    received = self.in_word >> 1
            self.position = (cycle + 1) % field.packet_cycles

        # Sync on lane 0 while enabled and out of step
        if not enabled:
            self.in_step = False
        elif not self.in_step and data & 1:
            self.in_step = True
            self.position = 0
        return mask, value, received, take


class Sample:
    __slots__ = ("out", "rx_valid", "rx_word", "take", "empty_start", "overrun", "in_step",
                 "on")


class NodeBench:
    """Plays the tester and both FIFOs, and checks every output at every edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.width = len(dut.ssn_data_in)
        self.channels = len(dut.tx_word)
        self.rng = random.Random(seed)
        self.edge = 0
        self.errors = []
        self.error_count = 0
        self.field = Field(self.width, self.channels, False, False, 1, 0)
        self.model = NodeModel(self.field)
        self.field_changed = True

        # Driven levels
        self.node_enable = 0
        self.reset_low = True
        self.driven = None

        # Expected outputs by edge
        self.expected_out = {}
        self.expected_rx = {}
        self.previous_in_step = False
        self.previous_overrun = False

        # Enable and empty-start tracking
        self.on_previous = 0
        self.on_pending = None
        self.on_falls = []
        self.empty_pulses = []
        self.reset_windows = []

        # Transmit FIFO
        self.tx_fifo = deque()
        self.tx_hold = 0
        self.tx_push_chance = 0.5

        # Receive FIFO
        self.rx_count = 0
        self.rx_capacity = RX_DEPTH
        self.rx_drain_chance = 1.0
        self.rx_emptying = 0
        self.rx_emptying_chance = 0.0
        self.drop_while_emptying = False

        # Tester
        self.stream_position = 0
        self.valid_chance = 0.7
        self.packet_valid = True

        # The node handles its field at every edge that sees node_on high
        self.strict_disable = False

        # Counts
        self.words_received = 0
        self.words_taken = 0
        self.words_dropped = 0
        self.words_emptied = 0
        self.syncs = 0

    # Errors

    def error(self, message):
        self.error_count += 1
        if len(self.errors) < REPORTED_ERRORS:
            self.errors.append(f"edge {self.edge}: {message} [{self.field.describe()}]")

    def finish(self, name):
        self.check_empty_pulses()
        if self.error_count:
            listing = "\n  ".join(self.errors)
            raise AssertionError(f"{name}: {self.error_count} mismatches, first ones:\n  {listing}")
        progress(f"{name}: {self.edge} edges, {self.syncs} syncs, {self.words_received} words "
                 f"received, {self.words_taken} taken, {self.words_dropped} dropped, "
                 f"{self.words_emptied} emptied, no mismatch")

    # Clock and reset

    async def start(self):
        dut = self.dut
        dut.ssn_clk.value = 0
        dut.ssn_rst_n.value = 1
        dut.ssn_data_in.value = 0
        self.drive_field()
        dut.cfg_node_en.value = 0
        dut.tb_rx_full.value = 0
        dut.tb_drop_while_emptying.value = 0
        dut.rx_emptying.value = 0
        dut.tx_valid.value = 0
        dut.tx_word.value = 0

        # Give ssn_rst_n a falling edge before the first clock edge
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.ssn_rst_n.value = 0
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.tb_clocks_on.value = 1
        Clock(dut.ssn_clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        await RisingEdge(dut.ssn_clk)
        self.expected_out[2] = (0, 0, 0, False)
        self.reset_windows.append([0, None])

        # Leave the reset after a few edges, as the reset synchronizer does
        for _ in range(3):
            await self.tick(self.noise())
        self.reset_low = False
        for _ in range(4):
            await self.tick(self.noise())

    # One bus cycle

    def drive(self, data):
        dut = self.dut
        edge = self.edge
        dut.ssn_data_in.value = data
        dut.ssn_rst_n.value = 0 if self.reset_low else 1
        dut.cfg_node_en.value = self.node_enable
        if self.field_changed:
            self.drive_field()
        tx_valid = 1 if self.tx_fifo and not self.tx_hold else 0
        tx_word = self.tx_fifo[0] if tx_valid else self.rng.getrandbits(self.channels)
        dut.tx_valid.value = tx_valid
        dut.tx_word.value = tx_word
        full = int(self.rx_count >= self.rx_capacity)
        emptying = int(self.rx_emptying > 0)
        dut.tb_rx_full.value = full
        dut.tb_drop_while_emptying.value = int(self.drop_while_emptying)
        dut.rx_emptying.value = emptying
        self.driven = (tx_valid, tx_word, full, emptying)

        # Words in flight when the reset falls may be finished or lost
        if self.reset_low and (self.reset_windows[-1][1] is not None):
            self.reset_windows.append([edge, None])
            for later in (edge, edge + 1):
                if later in self.expected_out:
                    passed, mask, value, _ = self.expected_out[later]
                    self.expected_out[later] = (passed, mask, value, True)
            if edge in self.expected_rx:
                self.expected_rx[edge] = (self.expected_rx[edge][0], True)
            self.model.reset()
            self.tx_fifo.clear()
            self.rx_count = 0
            self.rx_emptying = 0
        elif not self.reset_low and self.reset_windows[-1][1] is None:
            self.reset_windows[-1][1] = edge

    def drive_field(self):
        dut = self.dut
        field = self.field
        dut.cfg_rx_en.value = int(field.receive)
        dut.cfg_tx_en.value = int(field.transmit)
        dut.cfg_packet_m1.value = field.packet_cycles - 1
        dut.cfg_offset.value = field.offset
        self.field_changed = False

    def sample(self):
        dut = self.dut
        sample = Sample()
        sample.out = int(dut.ssn_data_out.value)
        sample.rx_valid = int(dut.node_rx_valid.value)
        sample.rx_word = int(dut.node_rx_word.value)
        sample.take = int(dut.node_tx_take.value)
        sample.empty_start = int(dut.node_tx_empty_start.value)
        sample.overrun = int(dut.node_overrun.value)
        sample.in_step = int(dut.node_in_step.value)
        sample.on = int(dut.node_on.value)
        return sample

    async def tick(self, data):
        self.edge += 1
        self.drive(data)
        await Timer(SAMPLE_PS, unit="ps")
        sample = self.sample()
        await RisingEdge(self.dut.ssn_clk)
        self.process(data, sample)

    def process(self, data, sample):
        edge = self.edge
        model = self.model
        tx_valid, tx_word, full, emptying = self.driven
        self.check_on(sample.on)
        enabled = bool(sample.on) and not self.reset_low

        # Bus, delayed by two cycles outside the out part
        expected = self.expected_out.pop(edge, None)
        if expected is not None:
            passed, mask, value, loose = expected
            wanted = (passed & ~mask) | (value & mask)
            if sample.out != wanted and not (loose and sample.out == passed):
                self.error(f"ssn_data_out {sample.out:#x}, expected {wanted:#x} "
                           f"(input {passed:#x} of edge {edge - 2}, out-part lanes {mask:#x})")

        # Receive word
        word, loose = self.expected_rx.pop(edge, (None, False))
        if sample.rx_valid:
            if word is None:
                self.error(f"node_rx_valid with word {sample.rx_word:#x}, expected no word")
            elif sample.rx_word != word:
                self.error(f"node_rx_word {sample.rx_word:#x}, expected {word:#x}")
        elif word is not None and not loose:
            self.error(f"no node_rx_valid, expected word {word:#x}")

        # Status levels, either edge one cycle late
        if sample.in_step != model.in_step and sample.in_step != self.previous_in_step:
            self.error(f"node_in_step {sample.in_step}, expected {int(model.in_step)}")
        if sample.overrun != model.overrun and sample.overrun != self.previous_overrun:
            self.error(f"node_overrun {sample.overrun}, expected {int(model.overrun)}")
        if self.reset_low and (sample.in_step or sample.overrun or sample.rx_valid or sample.take):
            self.error("node_in_step, node_overrun, node_rx_valid or node_tx_take high in reset")
        if sample.empty_start:
            self.empty_pulses.append(edge)

        # Step the reference, either way from the fall of cfg_node_en to that of node_on,
        # or only at the first edge that sees node_on low when the disable is checked
        if self.strict_disable:
            loose = model.in_step and not self.reset_low and not enabled
        else:
            loose = model.in_step and not self.reset_low and not (enabled and self.node_enable)
        process = model.in_step and (enabled or loose)
        self.previous_in_step = model.in_step
        mask, value, received, take = model.step(process, enabled, data, tx_valid, tx_word)
        if sample.take != take and not (loose and not sample.take):
            self.error(f"node_tx_take {sample.take}, expected {int(take)}")
        if model.in_step and not self.previous_in_step:
            self.syncs += 1
        self.expected_out[edge + 2] = (data, mask, value, loose)
        if received is not None:
            self.expected_rx[edge + 1] = (received, loose)

        # Transmit FIFO pops on the take and empties on the request
        if sample.take and tx_valid:
            self.tx_fifo.popleft()
            self.words_taken += 1
        if sample.empty_start:
            self.tx_fifo.clear()
            self.tx_hold = self.rng.randint(2, 12)
        elif self.tx_hold:
            self.tx_hold -= 1
        elif len(self.tx_fifo) < TX_DEPTH and self.rng.random() < self.tx_push_chance:
            self.tx_fifo.append(self.rng.getrandbits(self.channels))

        # Receive FIFO writes, drops when full, and drops without an overrun while emptied
        drop = False
        if sample.rx_valid:
            if emptying:
                self.words_emptied += 1
            elif full:
                drop = True
                self.words_dropped += 1
            else:
                self.rx_count += 1
                self.words_received += 1

        # Read side, which reads as empty until the emptying ends
        if self.rx_emptying:
            self.rx_emptying -= 1
            if not self.rx_emptying:
                self.rx_count = 0
        elif self.rx_emptying_chance and self.rng.random() < self.rx_emptying_chance:
            self.start_emptying()
        elif self.rx_count and self.rng.random() < self.rx_drain_chance:
            self.rx_count -= 1

        # Overrun is sticky while enabled
        self.previous_overrun = model.overrun
        model.overrun = enabled and (model.overrun or drop)

    def start_emptying(self, cycles=None):
        self.rx_emptying = cycles or self.rng.randint(3, 12)

    # Enable timing and the empty request

    def check_on(self, on):
        edge = self.edge
        if self.reset_low:
            if on:
                self.error("node_on high in reset")
            self.on_pending = None
            self.on_previous = 0
            return
        pending = self.on_pending
        if on != self.on_previous:
            if pending is None or pending[0] != on or not pending[1] <= edge <= pending[2]:
                self.error(f"node_on changed to {on} outside {ENABLE_EDGES_MIN} to "
                           f"{ENABLE_EDGES_MAX} edges after cfg_node_en")
            self.on_pending = None
            if not on:
                self.on_falls.append(edge)
        elif pending is not None and edge > pending[2]:
            self.error(f"node_on still {on} {ENABLE_EDGES_MAX} edges after cfg_node_en changed")
            self.on_pending = None
        self.on_previous = on

    def set_enable(self, value):
        if value != self.node_enable:
            first = self.edge + 1
            self.on_pending = (value, first + ENABLE_EDGES_MIN, first + ENABLE_EDGES_MAX)
        self.node_enable = value

    def check_empty_pulses(self):
        """One pulse around every fall of node_on, and none elsewhere outside resets."""
        pulses = list(self.empty_pulses)
        for fall in self.on_falls:
            near = [pulse for pulse in pulses if fall - 1 <= pulse <= fall + 1]
            if len(near) != 1:
                self.error(f"{len(near)} node_tx_empty_start cycles around the fall of node_on "
                           f"at edge {fall}, expected 1")
            for pulse in near:
                pulses.remove(pulse)
        for pulse in pulses:
            in_reset = any(start <= pulse <= (end if end is not None else self.edge) + 2
                           for start, end in self.reset_windows)
            if not in_reset:
                self.error(f"node_tx_empty_start at edge {pulse} without a fall of node_on")
        self.on_falls = []
        self.empty_pulses = []

    # Tester

    def noise(self, lane0=None):
        data = self.rng.getrandbits(self.width)
        if lane0 is not None:
            data = (data & ~1) | lane0
        return data

    def stream_data(self):
        """Next cycle of the tester's packets, with this die's valid bit chosen per packet."""
        field = self.field
        cycle = self.stream_position
        if cycle == 0:
            self.packet_valid = self.rng.random() < self.valid_chance
        data = self.rng.getrandbits(self.width)
        if field.receive and field.valid_position[0] == cycle:
            lane = field.valid_position[1]
            data = (data & ~(1 << lane)) | (int(self.packet_valid) << lane)
        self.stream_position = (cycle + 1) % field.packet_cycles
        return data

    async def idle(self, cycles, lane0=None):
        for _ in range(cycles):
            await self.tick(self.noise(lane0))

    async def stream(self, packets):
        start = self.edge
        for _ in range(packets * self.field.packet_cycles):
            await self.tick(self.stream_data())
        return self.edge - start

    def configure(self, field, **options):
        """Set a field while the node is off, and the pacing of the FIFOs and the tester."""
        assert not self.node_enable and not self.on_previous, "fields change only while off"
        self.field = field
        self.model.field = field
        self.field_changed = True
        self.valid_chance = options.get("valid", 0.7)
        self.tx_push_chance = options.get("push", 0.5)
        self.rx_capacity = options.get("capacity", RX_DEPTH)
        self.rx_drain_chance = options.get("drain", 0.8)
        self.rx_emptying_chance = options.get("emptying", 0.0)
        self.drop_while_emptying = options.get("drop_while_emptying", False)

    async def enable_and_sync(self, extra=0, lanes="low"):
        """Enable, hold lane 0 low for the settling time and send one sync cycle."""
        self.set_enable(1)
        for _ in range(SYNC_WAIT_EDGES + extra):
            await self.tick(0 if lanes == "low" else self.noise(0))
        await self.tick(self.noise(1))
        self.stream_position = 0
        if not self.model.in_step:
            self.error("the sync cycle did not bring the node into step")

    async def disable(self, keep_streaming=True):
        self.set_enable(0)
        for _ in range(ENABLE_EDGES_MAX + 3):
            if keep_streaming and self.model.in_step:
                await self.tick(self.stream_data())
            else:
                await self.tick(self.noise())

    async def reset(self, cycles, keep_streaming=True):
        """Assert ssn_rst_n with the enable falling, as rst_n does to the whole block."""
        self.reset_low = True
        self.node_enable = 0
        self.on_pending = None
        for _ in range(cycles):
            await self.tick(self.stream_data() if keep_streaming else self.noise())
        self.reset_low = False
        await self.idle(4)

    async def run_field(self, field, packets, **options):
        if self.node_enable or self.on_previous:
            await self.disable()
        self.configure(field, **options)
        await self.enable_and_sync(extra=self.rng.randint(0, 3))
        await self.stream(packets)


def field_of(bench, mode, packet_cycles, offset):
    receive, transmit = MODES[mode]
    return Field(bench.width, bench.channels, receive, transmit, packet_cycles, offset)


def part_bits(bench, mode):
    receive, transmit = MODES[mode]
    return (bench.channels + 1) * (int(receive) + int(transmit))


# Tests

@cocotb.test()
async def node_sync(dut):
    """Lane 0 ignored before the enable, first lane-0 cycle after it syncs, then data."""
    bench = NodeBench(dut, SEED + 1)
    await bench.start()
    for mode in MODES:
        packet_cycles = smallest_packet(bench.width, bench.channels, *MODES[mode])
        bench.configure(field_of(bench, mode, packet_cycles, 0), valid=0.5)

        # Lane 0 high while off
        await bench.idle(20)
        if bench.model.in_step:
            bench.error("lane 0 before the enable brought the node into step")

        # Enable with other lanes busy, wait longer than needed, then sync
        await bench.enable_and_sync(extra=bench.rng.randint(0, 20), lanes="noise")
        await bench.stream(12)
        progress(f"{mode}: synced after {bench.syncs} syncs, lane 0 carried data for 12 packets")
        await bench.disable()
    bench.finish("node_sync")


@cocotb.test()
async def node_disable_resync(dut):
    """Disable in mid-stream, lane 0 ignored while off, re-sync at another offset."""
    bench = NodeBench(dut, SEED + 2)
    await bench.start()
    for round_index in range(6):
        mode = list(MODES)[round_index % 3]
        bits = part_bits(bench, mode)
        packet_cycles = smallest_packet(bench.width, bench.channels, *MODES[mode]) + round_index
        offset = bench.rng.randint(0, packet_cycles * bench.width - bits)
        bench.configure(field_of(bench, mode, packet_cycles, offset))
        await bench.enable_and_sync(extra=bench.rng.randint(0, 5))
        await bench.stream(5)

        # Leave at a random cycle of a packet
        for _ in range(bench.rng.randrange(packet_cycles)):
            await bench.tick(bench.stream_data())
        await bench.disable()
        if bench.model.in_step:
            bench.error("the node stayed in step after the disable")
        await bench.idle(bench.rng.randint(1, 12))
    bench.finish("node_disable_resync")


@cocotb.test()
async def node_reset_midstream(dut):
    """ssn_rst_n in mid-stream keeps the bus moving and takes the node out of step."""
    bench = NodeBench(dut, SEED + 3)
    await bench.start()
    for round_index, cycles in enumerate((1, 2, 5, 9)):
        mode = list(MODES)[round_index % 3]
        bits = part_bits(bench, mode)
        packet_cycles = smallest_packet(bench.width, bench.channels, *MODES[mode]) + 1
        offset = bench.rng.randint(0, packet_cycles * bench.width - bits)
        bench.configure(field_of(bench, mode, packet_cycles, offset))
        await bench.enable_and_sync()
        await bench.stream(4)
        for _ in range(bench.rng.randrange(packet_cycles)):
            await bench.tick(bench.stream_data())
        await bench.reset(cycles)
        if bench.model.in_step:
            bench.error("the node stayed in step through the reset")

        # Lane 0 high after the reset, node still off
        await bench.idle(12)
        progress(f"reset of {cycles} cycles in a {mode} stream, bus passed through")

    # A reset while off, then one more stream
    await bench.reset(3, keep_streaming=False)
    await bench.run_field(field_of(bench, "both", smallest_packet(
        bench.width, bench.channels, True, True), 0), 6)
    await bench.disable()
    bench.finish("node_reset_midstream")


@cocotb.test()
async def node_overrun(dut):
    """A full FIFO sets the sticky overrun, emptying drops do not, disable clears it."""
    bench = NodeBench(dut, SEED + 4)
    await bench.start()
    packet_cycles = smallest_packet(bench.width, bench.channels, True, True)
    field = field_of(bench, "both", packet_cycles, 0)

    # Fill a FIFO of three words that nobody reads
    bench.configure(field, valid=1.0, capacity=3, drain=0.0)
    await bench.enable_and_sync()
    await bench.stream(3)
    bench.valid_chance = 0.0
    await bench.stream(1)
    if bench.rx_count != 3 or bench.model.overrun:
        bench.error(f"FIFO holds {bench.rx_count} words after 3 packets, expected 3")

    # Offer words while the full FIFO is emptied, with rx_drop high, then overrun it
    bench.valid_chance = 1.0
    bench.drop_while_emptying = True
    bench.start_emptying(4 * packet_cycles)
    await bench.stream(3)
    while bench.rx_emptying:
        await bench.tick(bench.stream_data())
    emptied = bench.words_emptied
    if emptied < 3 or bench.model.overrun:
        bench.error(f"{emptied} words emptied, expected at least 3 and no overrun")
    await bench.stream(5)
    if not bench.model.overrun or bench.words_dropped == 0:
        bench.error("a full FIFO did not overrun")
    progress(f"overrun after {bench.words_dropped} dropped words, {emptied} emptied "
             f"with rx_drop high and no overrun")

    # Sticky while the FIFO drains again, cleared by the disable
    bench.rx_drain_chance = 1.0
    await bench.stream(6)
    await bench.disable()
    await bench.idle(6)
    bench.configure(field, valid=1.0, capacity=RX_DEPTH, drain=1.0)
    await bench.enable_and_sync()
    await bench.stream(6)
    if bench.model.overrun:
        bench.error("overrun set without a full FIFO")
    await bench.disable()
    bench.finish("node_overrun")


@cocotb.test()
async def node_full_rate(dut):
    """One word each way in every packet at the smallest PACKET_CYCLES that holds the field."""
    bench = NodeBench(dut, SEED + 5)
    await bench.start()
    packets = 40
    for mode, (receive, transmit) in MODES.items():
        bits = part_bits(bench, mode)
        packet_cycles = smallest_packet(bench.width, bench.channels, receive, transmit)
        last = packet_cycles * bench.width - bits
        for offset in sorted({0, last, bench.rng.randint(0, last)}):
            field = field_of(bench, mode, packet_cycles, offset)
            if bench.node_enable:
                await bench.disable()
            while bench.tx_hold:
                await bench.idle(1)
            bench.configure(field, valid=1.0, push=1.0, capacity=RX_DEPTH, drain=1.0)
            while len(bench.tx_fifo) < TX_DEPTH:
                bench.tx_fifo.append(bench.rng.getrandbits(bench.channels))
            await bench.enable_and_sync()
            received = bench.words_received
            taken = bench.words_taken
            await bench.stream(packets)
            taken = bench.words_taken - taken

            # One more packet without a word lets the last word of a short packet arrive
            bench.valid_chance = 0.0
            await bench.stream(1)
            received = bench.words_received - received
            want_received = packets if receive else 0
            want_taken = packets if transmit else 0
            if (received, taken) != (want_received, want_taken):
                bench.error(f"{received} words received and {taken} taken in {packets} packets, "
                            f"expected {want_received} and {want_taken}")
            progress(f"{field.describe()}: {received} received, {taken} taken "
                     f"in {packets} packets")
    await bench.disable()
    bench.finish("node_full_rate")


@cocotb.test()
async def node_disable_strict(dut):
    """While node_on is high during a disable, every take is sent and every word offered."""
    bench = NodeBench(dut, SEED + 8)
    await bench.start()
    bench.strict_disable = True
    disables = 0
    for mode in ("transmit", "both", "receive"):
        bits = part_bits(bench, mode)
        smallest = smallest_packet(bench.width, bench.channels, *MODES[mode])
        for packet_cycles in (smallest, smallest + 1):
            for offset in sorted({0, packet_cycles * bench.width - bits}):
                for phase in range(packet_cycles):
                    while bench.tx_hold:
                        await bench.idle(1)
                    await bench.run_field(field_of(bench, mode, packet_cycles, offset), 3,
                                          valid=1.0, push=1.0, drain=1.0)
                    for _ in range(phase):
                        await bench.tick(bench.stream_data())
                    await bench.disable()
                    disables += 1
    progress(f"{disables} disables with words in both directions")
    bench.finish("node_disable_strict")


def field_cases(bench, rng):
    """Every offset of short packets, the ends and random offsets of long ones."""
    width = bench.width
    lengths = [1, 2, 3, MAX_PACKET_CYCLES] + [rng.randint(4, 40), rng.randint(41, 255)]
    cases = []
    for packet_cycles in lengths:
        for mode in MODES:
            bits = part_bits(bench, mode)
            last = packet_cycles * width - bits
            if last < 0:
                continue
            if last < 48:
                offsets = set(range(last + 1))
            else:
                # Ends, a field starting and one ending on a cycle boundary, random places
                ending = rng.randint(-(-bits // width), packet_cycles) * width - bits
                offsets = {0, last, width, last - width, ending,
                           rng.randrange(packet_cycles) * width}
                offsets |= {rng.randint(0, last) for _ in range(2)}
                offsets = {offset for offset in offsets if 0 <= offset <= last}
            cases += [(packet_cycles, mode, offset) for offset in sorted(offsets)]
    return cases


@cocotb.test()
async def node_field_positions(dut):
    """Field positions at PACKET_CYCLES 1, 2, 3, 256 and random lengths, every part mix."""
    bench = NodeBench(dut, SEED + 6)
    await bench.start()
    cases = field_cases(bench, random.Random(SEED + 60 + bench.width))
    previous_length = None
    for packet_cycles, mode, offset in cases:
        field = field_of(bench, mode, packet_cycles, offset)
        packets = 2 if packet_cycles > 64 else 3 if packet_cycles > 8 else 5
        await bench.run_field(field, packets, valid=0.7, push=0.6, drain=0.8)
        if packet_cycles != previous_length:
            progress(f"PACKET_CYCLES {packet_cycles}: "
                     f"{sum(1 for case in cases if case[0] == packet_cycles)} fields")
            previous_length = packet_cycles
    await bench.disable()
    progress(f"{len(cases)} fields checked")
    bench.finish("node_field_positions")


def random_field(bench, rng):
    mode = rng.choice(list(MODES))
    bits = part_bits(bench, mode)
    smallest = smallest_packet(bench.width, bench.channels, *MODES[mode])
    band = rng.random()
    if band < 0.6:
        packet_cycles = rng.randint(smallest, smallest + 4)
    elif band < 0.9:
        packet_cycles = rng.randint(smallest, 40)
    else:
        packet_cycles = rng.randint(max(smallest, 41), MAX_PACKET_CYCLES)
    offset = rng.randint(0, packet_cycles * bench.width - bits)
    return field_of(bench, mode, packet_cycles, offset)


@cocotb.test()
async def node_random_streams(dut):
    """Random fields, valid bits, FIFO fill and emptying, ended by a disable or a reset."""
    bench = NodeBench(dut, SEED + 7)
    await bench.start()
    rng = random.Random(SEED + 70 + bench.width * 100 + bench.channels)
    for segment in range(24):
        field = random_field(bench, rng)
        packets = max(3, min(80, 800 // field.packet_cycles))
        await bench.run_field(
            field, packets, valid=rng.choice((0.2, 0.5, 0.9, 1.0)), push=rng.random(),
            capacity=rng.randint(1, RX_DEPTH), drain=rng.choice((0.0, 0.05, 0.2, 0.5, 1.0)),
            emptying=rng.choice((0.0, 0.01, 0.03)), drop_while_emptying=rng.random() < 0.5)
        if rng.random() < 0.3:
            await bench.reset(rng.randint(1, 6))
        else:
            await bench.disable()
        if segment % 6 == 5:
            progress(f"{segment + 1} random streams, {bench.words_received} words received, "
                     f"{bench.words_dropped} dropped")
    bench.finish("node_random_streams")


# Builds

_results = {}


def build_results(build):
    """Run every test of a build in one simulation and keep the verdicts."""
    if build in _results:
        return _results[build]
    width, channels = BUILDS[build]
    rtl = REPO_ROOT / "rtl"
    build_name = f"tb_ssn_node_{build}"
    start = time.time()
    outcome = "passed"
    try:
        run_cocotb(
            "tb_ssn_node",
            [
                rtl / "tech" / "bdf_sync.v",
                rtl / "bdf_ssn_node.v",
                REPO_ROOT / "dv" / "units" / "ssn_node" / "tb_ssn_node.v",
            ],
            __name__,
            includes=[rtl / "include"],
            parameters={"SSN_WIDTH": width, "NUM_CHANNELS": channels},
            build_name=build_name,
            testcase=TESTS,
            run_name="all",
        )
    except (AssertionError, SystemExit, RuntimeError) as error:
        outcome = f"ended with {error!r}"
    results = results_since(sim_dir("verilator", __name__, build_name, "all"), start)
    print(f"[ssn_node] {build}: simulation {outcome} after {time.time() - start:.0f} s",
          flush=True)
    _results[build] = (results, outcome)
    return _results[build]


def cases():
    for build in BUILDS:
        for name in TESTS:
            marks = [pytest.mark.xdist_group(f"ssn_node_{build}")]
            reason = KNOWN_FAILURES.get((build, name))
            if reason:
                marks.append(pytest.mark.xfail(strict=True, reason=reason))
            yield pytest.param(build, name, id=f"{build}-{name}", marks=marks)


@pytest.mark.parametrize("build,name", list(cases()))
def test_bdf_ssn_node(build, name):
    results, outcome = build_results(build)
    assert name in results, f"{name} has no result, the simulation {outcome}"
    assert results[name] is None, f"{name}: {results[name]}"
