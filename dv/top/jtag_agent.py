# JTAG agent

import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer
from pyuvm import uvm_agent, uvm_component, uvm_monitor

from dv.top import tb_env
from dv.top.tb_env import read_value

# 16 MHz. The phase keeps every tck edge off the clk edges.
TCK_PERIOD_PS = 62500
TCK_PHASE_PS = 7300

IR_LENGTH = 4
IR_CAPTURE = 0b0101
IDCODE = 0b0001
IJTAG = 0b1000
BYPASS = 0b1111
IDCODE_LENGTH = 32
IDCODE_VALUE = 0x1BDF0001
MARKER_LENGTH = 12
SETTLE_EDGES = 10

NUM_SIBS = 10
SEGMENT_LENGTH = 52
WINDOW_BASES = (0x0000, 0x0400, 0x0800, 0x1000, 0x2000, 0x3000, 0x4000, 0x6000, 0x7000, 0x7400)
GOLDEN_SIB = 6
MEMORY_SIB = 7
OFFSET_MASK = 0x3FFF

STATUS_IDLE = 0
STATUS_BUSY = 1
STATUS_DONE = 2
STATUS_ERROR = 3
STATUS_NAMES = ("idle", "busy", "done", "error")

# TAP controller states and their successors for tms 0 and tms 1
RESET = "test-logic-reset"
IDLE = "run-test-idle"
NEXT_STATE = {
    RESET: (IDLE, RESET),
    IDLE: (IDLE, "select-dr"),
    "select-dr": ("capture-dr", "select-ir"),
    "capture-dr": ("shift-dr", "exit1-dr"),
    "shift-dr": ("shift-dr", "exit1-dr"),
    "exit1-dr": ("pause-dr", "update-dr"),
    "pause-dr": ("pause-dr", "exit2-dr"),
    "exit2-dr": ("shift-dr", "update-dr"),
    "update-dr": (IDLE, "select-dr"),
    "select-ir": ("capture-ir", RESET),
    "capture-ir": ("shift-ir", "exit1-ir"),
    "shift-ir": ("shift-ir", "exit1-ir"),
    "exit1-ir": ("pause-ir", "update-ir"),
    "pause-ir": ("pause-ir", "exit2-ir"),
    "exit2-ir": ("shift-ir", "update-ir"),
    "update-ir": (IDLE, "select-dr"),
}
SHIFT_STATES = ("shift-dr", "shift-ir")


def window_of(addr):
    """SIB whose window holds a byte address and the word offset within it."""
    addr &= 0xFFFC
    sib = max(index for index, base in enumerate(WINDOW_BASES) if addr >= base)
    return sib, (addr - WINDOW_BASES[sib]) // 4


def offset_from(sib, addr):
    """Word offset that reaches addr from the window of sib, modulo 0x10000."""
    return ((addr - WINDOW_BASES[sib]) % 0x10000) // 4


def address_of(sib, offset):
    return (WINDOW_BASES[sib] + 4 * offset) % 0x10000


# Segments


@dataclass
class Request:
    write: bool
    offset: int
    data: int = 0

    def encode(self):
        return 1 | int(self.write) << 1 | (self.offset & OFFSET_MASK) << 2 \
            | (self.data & 0xFFFFFFFF) << 16


@dataclass
class Segment:
    """Fields of one segment as Capture-DR loads them."""

    request: int = 0
    write: int = 0
    offset: int = 0
    data: int = 0
    status: int = STATUS_IDLE
    reserved: int = 0

    @classmethod
    def decode(cls, value):
        return cls(request=value & 1, write=(value >> 1) & 1, offset=(value >> 2) & OFFSET_MASK,
                   data=(value >> 16) & 0xFFFFFFFF, status=(value >> 48) & 3,
                   reserved=(value >> 50) & 3)

    @property
    def status_name(self):
        return STATUS_NAMES[self.status]

    def __str__(self):
        kind = "write" if self.write else "read"
        return (f"{self.status_name} {kind} offset {self.offset:#x} data {self.data:#010x}"
                + (f" request {self.request}" if self.request else "")
                + (f" reserved {self.reserved}" if self.reserved else ""))


@dataclass
class Scan:
    captured: int
    first_edge: int
    capture_edge: int
    update_edge: int
    update_ps: int


def edge_after_update(scan, edges):
    """The edges-th rising edge after the falling edge in the Update-DR of scan.

    The first rising edge after that falling edge is the one that leaves Update-DR.
    """
    return scan.update_edge + edges - 1


# Clock


class TckClock:
    """Free-running tck, asynchronous to clk; the TAP idles between scans with it."""

    def __init__(self, handle, period_ps=TCK_PERIOD_PS):
        self.handle = handle
        self.period_ps = period_ps
        self.edge = 0
        self.rise_times = {}
        self.last_rise_ps = None
        self.last_fall_ps = None
        self.task = None

    def start(self, phase_ps=TCK_PHASE_PS):
        self.task = cocotb.start_soon(self.drive(phase_ps))

    async def drive(self, phase_ps):
        self.handle.value = 0
        self.last_fall_ps = tb_env.now()
        await Timer(phase_ps, unit="ps")
        while True:
            period = self.period_ps
            high = period // 2
            self.edge += 1
            self.last_rise_ps = tb_env.now()
            self.rise_times[self.edge] = self.last_rise_ps
            self.handle.value = 1
            await Timer(high, unit="ps")
            self.last_fall_ps = tb_env.now()
            self.handle.value = 0
            await Timer(period - high, unit="ps")

    def time_of(self, edge):
        """Time of a coming rising edge at the present period."""
        return self.last_rise_ps + (edge - self.edge) * self.period_ps

    def edges_after(self, time_ps, count):
        """Index of the count-th rising edge after time_ps."""
        passed = (time_ps - self.last_rise_ps) // self.period_ps
        return self.edge + passed + count


# Driver


class JtagDriver(uvm_component):
    """Drives tms and tdi on falling edges of tck and samples tdo at each rising edge.

    The driver owns tck instead of using cocotbext-jtag, which stops tck between its
    transactions. The bridge advances only on tck edges, and the tests place captures
    at exact edge counts after Update-DR.
    """

    def build_phase(self):
        self.state = RESET
        self.instruction = IDCODE
        self.lock = Lock()
        self.errors = []
        self.reset_listeners = []
        self.rng = random.Random(0x7A9)
        self.clock = None

    def start_of_simulation_phase(self):
        self.dut = cocotb.top

    def error(self, message):
        self.errors.append(message)
        self.logger.error(message)

    async def start(self, period_ps=TCK_PERIOD_PS):
        """Start tck with trst_n low, then release it."""
        self.clock = TckClock(self.dut.tck, period_ps)
        self.dut.tms.value = 1
        self.dut.tdi.value = 0
        self.dut.trst_n.value = 0
        self.clock.start()
        self.enter_reset()
        await self.idle(3)
        await self.release_trst()

    def enter_reset(self):
        self.state = RESET
        self.instruction = IDCODE
        for listener in self.reset_listeners:
            listener()

    # Ticks

    async def run_ticks(self, plan, on_start=None):
        """Drive (tms, tdi) pairs from the next falling edge.

        plan is a list or a function of the first rising edge index that returns one.
        Returns the first edge and the tdo sampled at every rising edge.
        """
        async with self.lock:
            await FallingEdge(self.dut.tck)
            first = self.clock.edge + 1
            bits = plan(first) if callable(plan) else plan
            if on_start is not None:
                on_start(first, bits)
            samples = []
            for index, (tms, tdi) in enumerate(bits):
                if index:
                    await FallingEdge(self.dut.tck)
                self.dut.tms.value = tms
                self.dut.tdi.value = tdi
                await RisingEdge(self.dut.tck)
                samples.append(read_value(self.dut.tdo))
                previous = self.state
                if not read_value(self.dut.trst_n):
                    self.state = RESET
                else:
                    self.state = NEXT_STATE[self.state][tms]
                if self.state == RESET and previous != RESET:
                    self.enter_reset()
            return first, samples

    async def idle(self, count):
        """Hold the present stable state for count edges."""
        tms = 1 if self.state == RESET else 0
        if self.state not in (RESET, IDLE):
            raise RuntimeError(f"idle in state {self.state}")
        await self.run_ticks([(tms, 0)] * count)

    async def idle_until(self, time_ps):
        """Stay in the present stable state until time_ps has passed."""
        while tb_env.now() < time_ps:
            await self.idle(1)

    async def reset_tms(self, ones=5, lead=()):
        """Send lead ticks, then tms high ones times; returns the time Test-Logic-Reset
        was entered, or None if it was not."""
        state = self.state
        bits = list(lead) + [(1, 0)] * ones
        first, _ = await self.run_ticks(bits)
        for index, (tms, _) in enumerate(bits):
            state = NEXT_STATE[state][tms]
            if state == RESET and index >= len(lead):
                return self.clock.rise_times[first + index]
        return None

    async def assert_trst(self):
        self.dut.trst_n.value = 0
        self.enter_reset()
        await FallingEdge(self.dut.tck)
        self.dut.tms.value = 1

    async def release_trst(self):
        """Release trst_n in the low half of tck."""
        async with self.lock:
            await FallingEdge(self.dut.tck)
            await Timer(self.clock.period_ps // 4, unit="ps")
            self.dut.trst_n.value = 1

    def set_period(self, period_ps):
        self.clock.period_ps = period_ps

    # Scans

    def scan_plan(self, register, stream, length, idle=0):
        """Ticks from Run-Test/Idle or Test-Logic-Reset through one scan back to Run-Test/Idle."""
        bits = []
        if self.state == RESET:
            bits.append((0, 0))
        bits += [(0, 0)] * idle
        bits.append((1, 0))
        if register == "ir":
            bits.append((1, 0))
        bits += [(0, 0), (0, 0)]
        capture_index = len(bits) - 1
        for index in range(length):
            bits.append((int(index == length - 1), (stream >> index) & 1))
        bits += [(1, 0), (0, 0)]
        return bits, capture_index

    async def scan(self, register, value, length, capture_edge=None, update_after_ps=None,
                   on_start=None, marker=True):
        """Shift value into the IR or the DR and return what the capture loaded.

        A random marker follows the value, so the register length is checked: the marker
        must leave tdo exactly length bits after it entered.
        """
        if self.state not in (RESET, IDLE):
            raise RuntimeError(f"scan started in state {self.state}")
        extra = MARKER_LENGTH if marker else 0
        marker_bits = self.rng.getrandbits(extra) if extra else 0
        stream = marker_bits | (value & ((1 << length) - 1)) << extra
        total = length + extra
        layout = {}

        def plan(first):
            bits, capture_index = self.scan_plan(register, stream, total)
            lead = 0
            if capture_edge is not None:
                lead = capture_edge - (first + capture_index)
                if lead < 0:
                    raise RuntimeError(f"capture at edge {capture_edge} is too close, the "
                                       f"earliest is {first + capture_index}")
            elif update_after_ps is not None:
                update_index = len(bits) - 1
                while self.clock.time_of(first + update_index + lead) < update_after_ps:
                    lead += 1
            bits, capture_index = self.scan_plan(register, stream, total, lead)
            layout.update(capture=capture_index, first=first, count=len(bits))
            return bits

        first, samples = await self.run_ticks(plan, on_start)
        shifted = samples[layout["capture"] + 1:layout["capture"] + 1 + total]
        out = sum(bit << index for index, bit in enumerate(shifted))
        captured = out & ((1 << length) - 1)
        if extra and out >> length != marker_bits:
            self.error(f"{register.upper()} scan of {length} bits: the marker came out as "
                       f"{out >> length:#x} instead of {marker_bits:#x}, so the register is "
                       f"not {length} bits long")
        update_edge = first + layout["count"] - 1
        return Scan(captured, first, first + layout["capture"], update_edge,
                    self.clock.last_rise_ps)

    async def scan_ir(self, code, **kwargs):
        scan = await self.scan("ir", code, IR_LENGTH, **kwargs)
        self.instruction = code & 0xF
        if scan.captured != IR_CAPTURE:
            self.error(f"Capture-IR loaded {scan.captured:04b}, expected {IR_CAPTURE:04b}")
        return scan

    async def scan_dr(self, value, length, **kwargs):
        return await self.scan("dr", value, length, **kwargs)


# Monitor


class JtagMonitor(uvm_monitor):
    """Follows the TAP from tms and checks tdo and tdo_en against its state."""

    def build_phase(self):
        self.errors = []
        self.state = RESET
        self.clock = None
        self.edges_checked = 0
        self.prefix = ""

        # Data register checks, off unless a bench asks for them
        self.check_registers = False
        self.instruction = IDCODE
        self.open = [False] * NUM_SIBS
        self.register = None
        self.register_name = None
        self.bits_checked = 0

    def error(self, message):
        message = self.prefix + message
        if len(self.errors) < 20:
            self.logger.error(message)
        self.errors.append(message)

    async def run_phase(self):
        await tb_env.power_on_reset()
        await self.follow(cocotb.top)

    async def follow(self, pins):
        """Check the TAP whose tck, tms, trst_n, tdo and tdo_en are attributes of pins."""
        cocotb.start_soon(self.watch_output(pins, pins.tdo, "tdo"))
        cocotb.start_soon(self.watch_output(pins, pins.tdo_en, "tdo_en"))
        cocotb.start_soon(self.watch_trst(pins))
        while True:
            await RisingEdge(pins.tck)
            tdo_en = read_value(pins.tdo_en)
            tdo = read_value(pins.tdo)
            shifting = self.state in SHIFT_STATES
            if tdo_en != int(shifting):
                self.error(f"tdo_en is {tdo_en} in {self.state} at {tb_env.now()} ps")
            if not tdo_en and tdo:
                self.error(f"tdo is high with tdo_en low at {tb_env.now()} ps")
            self.edges_checked += 1
            if self.check_registers:
                self.follow_register(tdo, read_value(pins.tdi))
            if not read_value(pins.trst_n):
                self.state = RESET
            else:
                self.state = NEXT_STATE[self.state][read_value(pins.tms)]
            if self.state == RESET:
                self.tap_reset()

    async def watch_trst(self, pins):
        while True:
            await FallingEdge(pins.trst_n)
            self.state = RESET
            self.tap_reset()

    def tap_reset(self):
        self.instruction = IDCODE
        self.open = [False] * NUM_SIBS
        self.register = None

    def captured_bits(self):
        """Bits that the capture in the present state loads, in shift order, with None for a
        bit that the monitor cannot know (the fields of a segment that may have changed)."""
        if self.state == "capture-ir":
            return [(IR_CAPTURE >> bit) & 1 for bit in range(IR_LENGTH)]
        if self.instruction == IDCODE:
            return [(IDCODE_VALUE >> bit) & 1 for bit in range(IDCODE_LENGTH)]
        if self.instruction != IJTAG:
            return [0]
        bits = []
        for sib in range(NUM_SIBS):
            bits.append(int(self.open[sib]))
            if self.open[sib]:
                segment = [None] * SEGMENT_LENGTH

                # Request and reserved bits always capture 0
                segment[0] = segment[50] = segment[51] = 0
                bits += segment
        return bits

    def follow_register(self, tdo, tdi):
        """Compare tdo in a Shift state with the register selected at its capture, and
        follow the instruction and the SIBs through their updates."""
        if self.state in ("capture-ir", "capture-dr"):
            self.register = self.captured_bits()
            self.register_name = ("instruction" if self.state == "capture-ir"
                                  else f"data register of {self.instruction:04b}")
            return
        if self.register is None:
            return
        if self.state in SHIFT_STATES:
            expected = self.register.pop(0)
            self.register.append(tdi)
            if expected is not None:
                self.bits_checked += 1
                if tdo != expected:
                    self.error(f"tdo is {tdo} in {self.state} of the {self.register_name} at "
                               f"{tb_env.now()} ps, expected {expected}")
        elif self.state == "update-ir":
            code = sum(bit << index for index, bit in enumerate(self.register))
            self.instruction = code if code in (IDCODE, IJTAG) else BYPASS
            self.register = None
        elif self.state == "update-dr":
            if self.instruction == IJTAG:
                position = 0
                for sib in range(NUM_SIBS):
                    was_open = self.open[sib]
                    self.open[sib] = bool(self.register[position])
                    position += 1 + (SEGMENT_LENGTH if was_open else 0)
            self.register = None

    async def watch_output(self, pins, handle, name):
        while True:
            await handle.value_change
            time_ps = tb_env.now()
            on_fall = self.clock is not None and self.clock.last_fall_ps == time_ps
            if not (on_fall or not read_value(pins.trst_n)):
                self.error(f"{name} changed to {read_value(handle)} at {time_ps} ps, off a "
                           "falling edge of tck")


# IJTAG network


class IjtagPort:
    """Scans of the 1687 network with the expected state of every SIB and segment."""

    def __init__(self, driver):
        self.driver = driver
        self.open = [False] * NUM_SIBS
        self.segments = [Segment() for _ in range(NUM_SIBS)]
        driver.reset_listeners.append(self.tap_reset)

    def tap_reset(self):
        self.open = [False] * NUM_SIBS
        self.segments = [Segment() for _ in range(NUM_SIBS)]

    @property
    def length(self):
        return NUM_SIBS + SEGMENT_LENGTH * sum(self.open)

    def compose(self, sibs, requests):
        value, position = 0, 0
        for sib in range(NUM_SIBS):
            value |= int(sib in sibs) << position
            position += 1
            if self.open[sib]:
                if sib in requests:
                    value |= requests[sib].encode() << position
                position += SEGMENT_LENGTH
        return value

    def decode(self, captured):
        """SIB bits and the segments of the open SIBs."""
        bits, segments, position = [], {}, 0
        for sib in range(NUM_SIBS):
            bits.append((captured >> position) & 1)
            position += 1
            if self.open[sib]:
                segments[sib] = Segment.decode(captured >> position)
                position += SEGMENT_LENGTH
        return bits, segments

    async def select(self):
        if self.driver.instruction != IJTAG:
            await self.driver.scan_ir(IJTAG)

    async def scan(self, sibs=None, requests=None, busy_held=False, **kwargs):
        """One DR scan: SIBs in sibs end open, requests go to open segments.

        Returns the scan and the captured segments, which are checked against the
        expected fields on the way. A request to a segment that captured busy is
        ignored by the network only if the access cannot end before Update-DR, which
        busy_held asserts (rst_n held low).
        """
        await self.select()
        sibs = {sib for sib in range(NUM_SIBS) if self.open[sib]} if sibs is None else set(sibs)
        requests = dict(requests or {})
        closed = [sib for sib in requests if not self.open[sib]]
        if closed:
            raise RuntimeError(f"request to closed SIBs {closed}")
        scan = await self.driver.scan_dr(self.compose(sibs, requests), self.length, **kwargs)
        bits, captured = self.decode(scan.captured)
        for sib in range(NUM_SIBS):
            if bits[sib] != int(self.open[sib]):
                self.driver.error(f"SIB {sib} captured {bits[sib]} while "
                                  f"{'open' if self.open[sib] else 'closed'}")
        for sib, segment in captured.items():
            self.check_capture(sib, segment)
        racing = [sib for sib in requests
                  if captured[sib].status == STATUS_BUSY and not busy_held]
        if racing:
            raise RuntimeError(f"request to segments {racing} while they may still be busy")

        # Apply the Update-DR
        for sib, request in requests.items():
            if self.segments[sib].status != STATUS_BUSY:
                self.segments[sib] = Segment(write=int(request.write), offset=request.offset,
                                             data=request.data, status=STATUS_BUSY)
        self.open = [sib in sibs for sib in range(NUM_SIBS)]
        return scan, captured

    def check_capture(self, sib, observed):
        """Compare one captured segment with the expected fields and follow its status."""
        expected = self.segments[sib]
        problems = []
        if observed.request or observed.reserved:
            problems.append("request or reserved bits are set")
        if (observed.write, observed.offset) != (expected.write, expected.offset):
            problems.append(f"write and offset are not those of the last request "
                            f"({expected.write}, {expected.offset:#x})")
        if expected.status == STATUS_BUSY:
            if observed.status == STATUS_BUSY and observed.data != expected.data:
                problems.append(f"busy data is not the request data {expected.data:#010x}")
            if observed.status == STATUS_IDLE:
                problems.append("status went back to idle")
            if observed.status in (STATUS_DONE, STATUS_ERROR):
                ended_read = observed.status == STATUS_DONE and not observed.write
                if not ended_read and observed.data:
                    problems.append("data is not zero after a write or an error")
                self.segments[sib] = Segment(write=observed.write, offset=observed.offset,
                                             data=observed.data, status=observed.status)
        elif observed.status != expected.status or observed.data != expected.data:
            problems.append(f"expected the fields to stay {expected}")
        if problems:
            self.driver.error(f"segment {sib} captured {observed}: " + "; ".join(problems))

    async def open_sibs(self, sibs):
        """Open exactly the SIBs in sibs; the segments appear from the next scan on."""
        await self.scan(sibs)

    async def poll(self, sib, limit=12, **kwargs):
        """Capture until the segment of sib is no longer busy."""
        for _ in range(limit):
            _, captured = await self.scan(**kwargs)
            kwargs = {}
            if captured[sib].status != STATUS_BUSY:
                return captured[sib]
        raise AssertionError(f"segment {sib} still busy after {limit} captures")

    async def ensure_open(self, sib):
        if not self.open[sib]:
            await self.open_sibs({s for s in range(NUM_SIBS) if self.open[s]} | {sib})

    async def access(self, sib, request, bound=None, settle=SETTLE_EDGES, **kwargs):
        """One access through the segment of sib, returning the final captured segment.

        The first capture is at the settle-th rising edge after the edge that leaves
        Update-DR. With bound set, it is at the bound-th rising edge after the falling
        edge in Update-DR instead, and the access must have ended by then.
        """
        await self.ensure_open(sib)
        scan, _ = await self.scan(requests={sib: request}, **kwargs)
        capture_edge = scan.update_edge + settle
        if bound is not None:
            capture_edge = edge_after_update(scan, bound)
        _, captured = await self.scan(capture_edge=capture_edge)
        if captured[sib].status != STATUS_BUSY:
            return captured[sib]
        if bound is not None:
            self.driver.error(f"segment {sib} is still busy at the {bound}th rising edge "
                              f"after the falling edge in Update-DR (edge {capture_edge})")
        return await self.poll(sib)


class JtagAgent(uvm_agent):
    def build_phase(self):
        self.driver = JtagDriver("driver", self)
        self.monitor = JtagMonitor("monitor", self)

    def connect_phase(self):
        self.port = IjtagPort(self.driver)

    async def start(self, period_ps=TCK_PERIOD_PS):
        await self.driver.start(period_ps)
        self.monitor.clock = self.driver.clock

    @property
    def errors(self):
        return self.driver.errors + self.monitor.errors
