# Top-level pyuvm environment

import bisect
import logging
import random
from collections import deque
from dataclasses import dataclass
from typing import Optional

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster
from pyuvm import (
    ConfigDB,
    uvm_agent,
    uvm_analysis_port,
    uvm_component,
    uvm_driver,
    uvm_env,
    uvm_monitor,
    uvm_scoreboard,
    uvm_sequence,
    uvm_sequence_item,
    uvm_sequencer,
    uvm_tlm_analysis_fifo,
)

from dv.model import regs

# A 16 ns clock stands in for 64 MHz, so every edge falls on a whole nanosecond.
CLOCK_PERIOD_PS = 16000
HALF_PERIOD_PS = CLOCK_PERIOD_PS // 2
HANDSHAKE_LIMIT = 65536

# Logic values other than 0 and 1 read as 0, H as 1
UNKNOWN_AS_ZERO = str.maketrans({"X": "0", "Z": "0", "U": "0", "W": "0", "L": "0", "-": "0",
                                 "x": "0", "z": "0", "H": "1", "h": "1"})

CUT_SIGNALS = (
    "cut_clk", "cut_se", "cut_si", "cut_so", "cut_test_mode", "cut_tp_ctrl_en",
    "cut_tp_obs_en", "rst_req", "rst_ack", "rst_n", "irq", "chan_strobe", "tdo_en",
    "cut_domain_test", "cut_iso", "rst_domains", "func_rst_n",
)


# Set by bring_up once both resets are asserted. The monitors check from then on, because
# every variable starts from a random value and the outputs mean nothing before the reset.
power_on = None


async def power_on_reset():
    await power_on.wait()


# Times are kept relative to the start of the clock, so that rising edges fall on
# multiples of the period also in the second and later tests of one simulation.
clock_origin_ps = 0


def now():
    return int(get_sim_time("ps")) - clock_origin_ps


def edge_time(edge):
    return edge * CLOCK_PERIOD_PS


def current_cycle():
    """Index of the last rising edge at or before the present time."""
    return now() // CLOCK_PERIOD_PS


def read_value(handle):
    """Value as an integer, with X and Z bits read as 0.

    Only a four-state simulator shows X and Z. There the X monitor reports them wherever
    they matter, so the logs and checks that call this one see plain integers.
    """
    value = handle.value
    if not value.is_resolvable:
        return int(str(value).translate(UNKNOWN_AS_ZERO) or "0", 2)
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def unknown_bits(handle):
    """Mask of the bits of a handle that are not 0 or 1."""
    text = str(handle.value)
    return sum(1 << index for index, char in enumerate(reversed(text)) if char not in "01")


def four_state():
    return "icarus" in cocotb.SIM_NAME.lower()


def gate_level():
    """The block is a synthesized netlist, which has no internal signals to probe."""
    return "bdf_gate" in cocotb.plusargs


def byte_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


async def wait_until(time_ps):
    """Wait until an absolute simulation time, which must lie ahead."""
    delay = time_ps - now()
    if delay < 0:
        raise RuntimeError(f"time {time_ps} ps is already past ({now()} ps)")
    if delay:
        await Timer(delay, unit="ps")


async def wait_cycles(count):
    """Wait count cycles and land on the falling edge that follows."""
    target = (current_cycle() + count) * CLOCK_PERIOD_PS + HALF_PERIOD_PS
    await wait_until(target)


# Signal change logs


class SignalLog:
    """Every value of one signal with the time it took it."""

    def __init__(self, handle):
        self.handle = handle
        self.times = [now()]
        self.values = [read_value(handle)]

    async def watch(self):
        while True:
            await self.handle.value_change
            self.times.append(now())
            self.values.append(read_value(self.handle))

    @property
    def value(self):
        return self.values[-1]

    def at(self, time_ps):
        """Value after every change at or before time_ps."""
        index = bisect.bisect_right(self.times, time_ps) - 1
        return self.values[max(index, 0)]

    def before(self, time_ps):
        """Value just before time_ps."""
        index = bisect.bisect_left(self.times, time_ps) - 1
        return self.values[max(index, 0)]

    def after_edge(self, edge):
        return self.at(edge_time(edge))

    def before_edge(self, edge):
        return self.before(edge_time(edge))

    def changes(self, start_ps=0, end_ps=None):
        """(time, old, new) for every real change in [start_ps, end_ps]."""
        first = bisect.bisect_left(self.times, start_ps)
        result = []
        previous = self.before(start_ps)
        for index in range(first, len(self.times)):
            time_ps = self.times[index]
            if end_ps is not None and time_ps > end_ps:
                break
            if index + 1 < len(self.times) and self.times[index + 1] == time_ps:
                continue
            value = self.values[index]
            if value != previous:
                result.append((time_ps, previous, value))
                previous = value
        return result

    def bit_edges(self, bit, rising=True, start_ps=0, end_ps=None):
        """Times at which one bit rose (or fell)."""
        times = []
        for time_ps, old, new in self.changes(start_ps, end_ps):
            old_bit, new_bit = (old >> bit) & 1, (new >> bit) & 1
            if old_bit != new_bit and new_bit == int(rising):
                times.append(time_ps)
        return times


# APB agent


class ApbItem(uvm_sequence_item):
    def __init__(self, name="apb_item", write=False, addr=0, data=0, strb=0xF, prot=0,
                 at_edge=None, follow=()):
        super().__init__(name)
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.prot = prot
        self.at_edge = at_edge
        self.follow = list(follow)
        self.transfer = None

    def __str__(self):
        kind = "write" if self.write else "read"
        return f"{kind} {self.addr:#06x} data {self.data:#010x} strb {self.strb:x}"


@dataclass
class ApbTransfer:
    write: bool
    addr: int
    wdata: int
    strb: int
    prot: int
    setup_edge: int
    complete_edge: int = -1
    prdata: int = 0
    pslverr: int = 0

    @property
    def waits(self):
        return self.complete_edge - self.setup_edge - 2

    def describe(self):
        kind = f"write {self.wdata:#010x} strb {self.strb:x}" if self.write else "read"
        return f"{kind} at {self.addr:#06x} (setup edge {self.setup_edge})"


class ApbAccessSeq(uvm_sequence):
    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


class ApbMonitor(uvm_monitor):
    """Samples the bus at every falling edge of an access."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.errors = []

    def error(self, message):
        self.errors.append(message)
        self.logger.error(message)

    async def run_phase(self):
        await power_on_reset()
        cocotb.start_soon(self.watch_prdata())
        dut = cocotb.top
        pending = None
        while True:
            if pending is None and not read_value(dut.PSEL):
                await RisingEdge(dut.PSEL)
            await FallingEdge(dut.clk)
            cycle = current_cycle()
            psel = read_value(dut.PSEL)
            penable = read_value(dut.PENABLE)
            pready = read_value(dut.PREADY)
            prdata = read_value(dut.PRDATA)

            # Start a transfer in its setup phase
            if pending is None:
                if not psel:
                    continue
                if penable:
                    self.error(f"PENABLE high in the setup phase at cycle {cycle}")
                pending = ApbTransfer(
                    write=bool(read_value(dut.PWRITE)), addr=read_value(dut.PADDR),
                    wdata=read_value(dut.PWDATA), strb=read_value(dut.PSTRB),
                    prot=read_value(dut.PPROT), setup_edge=cycle)
                continue

            # Follow the access phase
            if not (psel and penable):
                self.error(f"{pending.describe()} left before PREADY")
                pending = None
                continue
            if read_value(dut.PADDR) != pending.addr or bool(read_value(dut.PWRITE)) != pending.write:
                self.error(f"{pending.describe()} changed address or direction in its access phase")
            if not pready:
                continue
            pending.complete_edge = cycle + 1
            pending.prdata = prdata
            pending.pslverr = read_value(dut.PSLVERR)
            self.ap.write(pending)
            pending = None

    async def watch_prdata(self):
        dut = cocotb.top
        while True:
            await dut.PRDATA.value_change
            if not read_value(dut.PRDATA):
                continue
            await ReadOnly()
            reading = (read_value(dut.PSEL) and read_value(dut.PENABLE)
                       and not read_value(dut.PWRITE))
            if read_value(dut.PRDATA) and not (read_value(dut.PREADY) and reading):
                self.error(f"PRDATA is {read_value(dut.PRDATA):#010x} at {now()} ps "
                           "without a read completing")


class ApbDriver(uvm_driver):
    """Hands each item to the cocotbext-apb master at a falling edge, with the items that
    follow it back to back."""

    def build_phase(self):
        self.completions = uvm_tlm_analysis_fifo("completions", self)
        self.seed = 1

    def start_of_simulation_phase(self):
        dut = cocotb.top
        bus = ApbBus(dut, None, optional_signals=["penable", "pstrb", "pprot"])
        self.host = ApbMaster(bus, dut.clk, timeout_max=64, seednum=self.seed)
        self.host.log.setLevel(logging.WARNING)

    async def run_phase(self):
        dut = cocotb.top
        while True:
            item = await self.seq_item_port.get_next_item()

            # Queue at the falling edge before the setup edge
            if item.at_edge is None:
                await FallingEdge(dut.clk)
            else:
                await wait_until(edge_time(item.at_edge - 1) + HALF_PERIOD_PS)
            accesses = [item] + item.follow
            for access in accesses:
                if access.write:
                    self.host.write_nowait(access.addr, access.data, strb=access.strb,
                                           prot=access.prot)
                else:
                    self.host.read_nowait(access.addr, prot=access.prot)

            # Finish after the last completion edge
            for access in accesses:
                access.transfer = await self.completions.get()
            self.host.queue_rx.clear()
            await RisingEdge(dut.clk)
            self.seq_item_port.item_done()


class ApbAgent(uvm_agent):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = ApbDriver("driver", self)
        self.monitor = ApbMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.ap.connect(self.driver.completions.analysis_export)


class Registers:
    """Register accesses as one-item sequences on the APB agent."""

    def __init__(self, sequencer):
        self.sequencer = sequencer

    async def access(self, write, addr, data=0, strb=0xF, prot=0, at_edge=None):
        item = ApbItem(write=write, addr=addr, data=data, strb=strb, prot=prot, at_edge=at_edge)
        await ApbAccessSeq("access", [item]).start(self.sequencer)
        return item.transfer

    async def write(self, addr, data, strb=0xF, **kwargs):
        return await self.access(True, addr, data, strb, **kwargs)

    async def read(self, addr, **kwargs):
        return (await self.access(False, addr, **kwargs)).prdata

    async def write_all(self, pairs):
        for addr, data in pairs:
            await self.write(addr, data)


# Reset controller


class ResetResponder(uvm_component):
    """Answers rst_req with rst_ack and resets the requested CUT domains while it acknowledges.

    Only the domains whose rst_domains bit is high when rst_req rises are reset. In mode
    "never" every request is withheld until answer() is called, and a request that is still
    high then is answered after the usual delay.
    """

    MODES = ("prompt", "late", "never")

    def build_phase(self):
        self.mode = "prompt"
        self.prompt_range = (2, 12)
        self.rng = random.Random(0x5EED)
        self.requests = []
        self.acks = []
        self.reset_domains = []

    def withhold(self):
        self.mode = "never"

    def answer(self):
        self.mode = "prompt"

    def delay(self):
        if self.mode == "late":
            return HANDSHAKE_LIMIT + self.rng.randint(16, 64)
        return self.rng.randint(*self.prompt_range)

    async def run_phase(self):
        dut = cocotb.top
        all_domains = (1 << len(dut.func_rst_n)) - 1
        while True:
            await RisingEdge(dut.rst_req)
            self.requests.append(current_cycle())
            domains = read_value(dut.rst_domains) & all_domains

            # Withhold the answer until told otherwise or the request falls
            while self.mode == "never" and read_value(dut.rst_req):
                await FallingEdge(dut.clk)
            if not read_value(dut.rst_req):
                continue

            # Acknowledge and hold the requested domains in reset
            await wait_cycles(self.delay())
            if read_value(dut.rst_req):
                dut.rst_ack.value = 1
                dut.func_rst_n.value = all_domains & ~domains
                self.acks.append(current_cycle())
                self.reset_domains.append(domains)
                await FallingEdge(dut.rst_req)

            # Release after the request falls
            await wait_cycles(self.rng.randint(2, 12))
            dut.rst_ack.value = 0
            dut.func_rst_n.value = all_domains


class TwinComparator:
    """Per-domain comparison of the CUT with its mission twin in the testbench.

    The testbench counts, for each domain whose twin_check_en bit is set, the cycles in
    which any flop of that domain differs from the twin. A count is cleared while its
    enable is low.
    """

    def __init__(self):
        self.dut = cocotb.top
        self.num_domains = len(self.dut.twin_check_en)

    def enable(self, domains):
        """Compare the domains of the mask domains from the next falling edge on."""
        self.dut.twin_check_en.value = domains & ((1 << self.num_domains) - 1)

    def disable(self):
        self.dut.twin_check_en.value = 0

    @property
    def enabled(self):
        return read_value(self.dut.twin_check_en)

    def counts(self):
        """Cycles counted so far for each domain, domain 0 first."""
        value = read_value(self.dut.twin_diffs)
        return [(value >> (32 * domain)) & 0xFFFFFFFF for domain in range(self.num_domains)]


# CUT side


class CutMonitor(uvm_monitor):
    """Logs every change on the CUT side and the reset handshake."""

    def build_phase(self):
        self.logs = {}

    def start_of_simulation_phase(self):
        dut = cocotb.top
        for name in CUT_SIGNALS:
            self.logs[name] = SignalLog(getattr(dut, name))
        self.num_domains = len(dut.cut_clk)
        self.num_chains = len(dut.cut_si)

    async def run_phase(self):
        for log in self.logs.values():
            cocotb.start_soon(log.watch())

    def __getitem__(self, name):
        return self.logs[name]

    def pulses(self, domain, first_edge, last_edge):
        """Edges in [first_edge, last_edge] at which cut_clk[domain] pulsed."""
        times = self.logs["cut_clk"].bit_edges(domain, True, edge_time(first_edge),
                                               edge_time(last_edge))
        return [time_ps // CLOCK_PERIOD_PS for time_ps in times]

    async def wait_for(self, name, predicate, timeout_cycles):
        """Wait until a logged signal satisfies predicate, or fail after timeout_cycles."""
        log = self.logs[name]
        limit = now() + timeout_cycles * CLOCK_PERIOD_PS
        while not predicate(log.value):
            if now() >= limit:
                raise AssertionError(f"{name} did not reach the awaited value within "
                                     f"{timeout_cycles} cycles")
            await FallingEdge(cocotb.top.clk)
        return current_cycle()


class PulseMonitor(uvm_component):
    """Every cut_clk pulse must rise with clk and fall half a cycle later."""

    def build_phase(self):
        self.errors = []

    async def run_phase(self):
        await power_on_reset()
        dut = cocotb.top
        previous = read_value(dut.cut_clk)
        while True:
            await dut.cut_clk.value_change
            value = read_value(dut.cut_clk)
            time_ps = now()
            rising = value & ~previous
            falling = previous & ~value
            previous = value
            if not time_ps:
                continue
            if rising and time_ps % CLOCK_PERIOD_PS:
                self.error(f"cut_clk {rising:#x} rose at {time_ps} ps, off a clk rising edge")
            if falling and time_ps % CLOCK_PERIOD_PS != HALF_PERIOD_PS:
                self.error(f"cut_clk {falling:#x} fell at {time_ps} ps, off a clk falling edge")

    def error(self, message):
        if len(self.errors) < 20:
            self.logger.error(message)
        self.errors.append(message)


class ModeExitMonitor(uvm_component):
    """cut_test_mode may fall only under rst_ack or rst_n, with every cut_se low."""

    def build_phase(self):
        self.errors = []
        self.exits = []

    async def run_phase(self):
        await power_on_reset()
        dut = cocotb.top
        while True:
            await FallingEdge(dut.cut_test_mode)
            await ReadOnly()
            time_ps = now()
            self.exits.append(time_ps)
            reset = not read_value(dut.rst_n)
            acknowledged = read_value(dut.rst_ack)
            se = read_value(dut.cut_se)
            if not (reset or acknowledged):
                self.error(f"cut_test_mode fell at {time_ps} ps with rst_ack low and rst_n high")
            if se:
                self.error(f"cut_test_mode fell at {time_ps} ps with cut_se {se:#x}")

    def error(self, message):
        self.logger.error(message)
        self.errors.append(message)


# Tester channels


class ChannelDriver(uvm_component):
    """Presents the next channel word on chan_in in every cycle in which chan_strobe is high."""

    def build_phase(self):
        self.armed = Event()
        self.rng = random.Random(0xC4A7)
        self.clear()

    def clear(self):
        self.loads = deque()
        self.current = deque()
        self.load_index = -1
        self.taken = []
        self.extra = []

    def arm(self, loads):
        """Queue one list of words per load, in the order in which the run takes them."""
        self.clear()
        self.loads = deque(list(words) for words in loads)
        self.armed.set()

    def disarm(self):
        self.armed.clear()
        cocotb.top.chan_in.value = 0

    @property
    def pending(self):
        return len(self.current) + sum(len(words) for words in self.loads)

    def next_word(self):
        while not self.current and self.loads:
            self.current = deque(self.loads.popleft())
            self.load_index += 1
        return self.current.popleft() if self.current else None

    async def run_phase(self):
        dut = cocotb.top
        width = len(dut.chan_in)
        while True:
            if not self.armed.is_set():
                await self.armed.wait()
            await FallingEdge(dut.clk)
            if not self.armed.is_set():
                continue

            # Drive noise between strobes
            # A block that samples chan_in at any other edge then loads a wrong slice.
            if not read_value(dut.chan_strobe):
                dut.chan_in.value = self.rng.getrandbits(width)
                continue

            # Present the word for the edge that ends this cycle
            edge = current_cycle() + 1
            word = self.next_word()
            if word is None:
                self.extra.append(edge)
                word = self.rng.getrandbits(width)
            else:
                self.taken.append((edge, self.load_index, word))
            dut.chan_in.value = word


# Register mirror and scoreboard


@dataclass
class Prediction:
    pslverr: int
    data: Optional[int]
    mask: int = 0xFFFFFFFF
    waits: tuple = (1, 1)


class RegisterMirror:
    """Expected register contents, updated from accepted writes and the model."""

    IDLE_STATUS_MASK = 0xFFFFFF8F
    RUN_REGISTERS = (regs.STATUS, regs.STICKY, regs.ERROR_INFO, regs.PATTERN_LIVE, regs.THR_RUN,
                     regs.THR_ADDED)

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        self.known = {}
        self.records = [regs.ResultRecord() for _ in range(self.params["NUM_SESSIONS"])]
        self.windows = [[0] * regs.MEM_WINDOW_WORDS for _ in range(self.params["NUM_MEMS"])]
        self.sticky = 0
        self.error_info = 0
        self.pattern_live = 0
        self.status_mask = 0xFFFFFFFF
        self.running = False

    def value(self, addr):
        """(value, mask) expected on a read of a mapped address, value None if unknown."""
        addr &= 0xFFFC
        register = regs.lookup(addr, self.params)
        in_results = regs.RESULT_BASE <= addr < regs.SEED_BASE
        in_windows = register is not None and regs.in_mem_window(addr)
        if self.running and (addr in self.RUN_REGISTERS or in_results or in_windows):
            return None, 0
        if in_windows:
            memory, offset = divmod(addr - regs.MEM_BASE, regs.MEM_STRIDE)
            return self.windows[memory][offset // 4], 0xFFFFFFFF
        if addr == regs.STATUS:
            return 0, self.status_mask

        # Leave the live throttle status to the tests that model it
        if addr == regs.THR_STATUS and addr not in self.known:
            return None, 0
        if addr == regs.STICKY:
            return self.sticky, 0xFFFFFFFF
        if addr == regs.ERROR_INFO:
            return self.error_info, 0xFFFFFFFF
        if addr == regs.PATTERN_LIVE:
            return self.pattern_live, (0 if self.pattern_live is None else 0xFFFFFFFF)
        if in_results:
            session, offset = divmod(addr - regs.RESULT_BASE, regs.RESULT_STRIDE)
            return self.records[session].words()[offset // 4], 0xFFFFFFFF
        if register.name == "CTRL":
            return 0, 0xFFFFFFFF
        return self.known.get(addr, register.reset), 0xFFFFFFFF

    def predict(self, transfer, busy):
        addr = transfer.addr & 0xFFFC
        register = regs.lookup(addr, self.params)
        waits = (2, 4) if register is not None and regs.in_golden_window(addr) else (1, 1)

        # Reads
        if not transfer.write:
            if register is None:
                return Prediction(1, 0)
            value, mask = self.value(addr)
            return Prediction(0, value, mask, waits)

        # Writes
        data, strobe = transfer.wdata, transfer.strb
        if register is not None and register.name == "CTRL":
            key = strobe == 0xF and data in (regs.START_KEY, regs.ABORT_KEY)
            if not key or (busy and data == regs.START_KEY):
                return Prediction(1, 0)
            return Prediction(0, 0)
        if register is None or busy or register.access == regs.RO:
            return Prediction(1, 0)
        return Prediction(0, 0, waits=waits)

    def apply(self, transfer, busy):
        """Update the mirror with a write that the block accepted."""
        if not transfer.write or transfer.pslverr:
            return
        addr = transfer.addr & 0xFFFC
        register = regs.lookup(addr, self.params)
        if register is None:
            return
        mask = byte_mask(transfer.strb)
        if register.name == "CTRL":
            if transfer.wdata == regs.START_KEY and not busy:
                self.running = True
            return
        if register.access == regs.RW1C:
            self.sticky &= ~(transfer.wdata & mask & register.writable)
            return
        old = self.value(addr)[0] or 0
        value = ((old & ~mask) | (transfer.wdata & mask)) & register.writable
        if regs.in_mem_window(addr):
            memory, offset = divmod(addr - regs.MEM_BASE, regs.MEM_STRIDE)
            self.windows[memory][offset // 4] = value
            return
        self.known[addr] = value

    def apply_run(self, result, config_error=False):
        """Take the outcome of a finished run from the model."""
        self.sticky |= result.sticky
        self.error_info = result.error_info
        self.known[regs.THR_RUN] = getattr(result, "thr_run", 0)
        self.known[regs.THR_ADDED] = getattr(result, "thr_added", 0)
        if not config_error:
            self.records = list(result.records)

            # Take the model's windows, or clear words 0 and 1 as a passing START does
            if getattr(result, "windows", None) is not None:
                self.windows = [list(window) for window in result.windows]
            else:
                for window in self.windows:
                    window[0:2] = [0, 0]
        self.status_mask = self.IDLE_STATUS_MASK
        self.pattern_live = None
        self.running = False


class Scoreboard(uvm_scoreboard):
    """Checks every APB transfer against the mirror and the rules of the bus."""

    # An access in flight while the block is in reset ends at this edge after rst_n rises
    RESET_COMPLETE_EDGE = 3

    def build_phase(self):
        self.fifo = uvm_tlm_analysis_fifo("fifo", self)
        self.errors = []
        self.mode = "idle"
        self.transfers = []
        self.reset_transfers = []
        self.mirror = None

    def connect_phase(self):
        self.cut = self.parent.cut
        self.params = self.parent.params
        self.mirror = RegisterMirror(self.params)

    async def run_phase(self):
        while True:
            transfer = await self.fifo.get()
            self.transfers.append(transfer)
            self.check(transfer)
            if self.parent.x_monitor is not None:
                self.parent.x_monitor.write_seen(transfer)

    def error(self, message):
        if len(self.errors) < 40:
            self.logger.error(message)
        self.errors.append(message)

    def blindness(self, transfer):
        """With CPU_IN_CUT, "blind" when test mode hides the block for the whole transfer
        and "mixed" when test mode changed during it."""
        if not self.params.get("CPU_IN_CUT"):
            return None
        log = self.cut["cut_test_mode"]
        start, end = edge_time(transfer.setup_edge), edge_time(transfer.complete_edge)
        if log.changes(start, end):
            return "mixed"
        return "blind" if log.before(start) == 1 else None

    def reset_in_flight(self, transfer):
        """(True, cycle in which rst_n last rose) when rst_n fell during the transfer."""
        changes = self.cut["rst_n"].changes(edge_time(transfer.setup_edge),
                                            edge_time(transfer.complete_edge))
        rises = [time_ps // CLOCK_PERIOD_PS for time_ps, _, new in changes if new]
        return any(not new for _, _, new in changes), (rises[-1] if rises else None)

    def check_reset_rule(self, transfer, release):
        """Never performed, and refused with PSLVERR and zero data after the release."""
        self.reset_transfers.append(transfer)
        expected_edge = None if release is None else release + self.RESET_COMPLETE_EDGE
        if transfer.complete_edge != expected_edge or not transfer.pslverr or transfer.prdata:
            self.error(f"{transfer.describe()} in flight at rst_n: completed at edge "
                       f"{transfer.complete_edge} with PSLVERR {transfer.pslverr} and PRDATA "
                       f"{transfer.prdata:#x}, expected edge {expected_edge}, PSLVERR 1, PRDATA 0")

    def check(self, transfer):
        in_flight, release = self.reset_in_flight(transfer)
        if in_flight:
            self.check_reset_rule(transfer, release)
            return
        blindness = self.blindness(transfer)
        if blindness == "mixed":
            self.logger.info(f"{transfer.describe()} spans a test mode change, not checked")
            return
        if blindness == "blind":
            if transfer.waits != 0 or transfer.prdata or transfer.pslverr:
                self.error(f"{transfer.describe()} in test mode with CPU_IN_CUT: waits "
                           f"{transfer.waits}, PRDATA {transfer.prdata:#x}, PSLVERR "
                           f"{transfer.pslverr}, expected 0, 0, 0")
            return
        if transfer.write and transfer.prdata:
            self.error(f"{transfer.describe()}: PRDATA {transfer.prdata:#x} on a write")
        if self.mode == "quiet":
            return
        busy = self.mode == "busy"
        expected = self.mirror.predict(transfer, busy)
        low, high = expected.waits
        if not low <= transfer.waits <= high:
            self.error(f"{transfer.describe()}: {transfer.waits} wait states, expected "
                       f"{low} to {high}")
        if transfer.pslverr != expected.pslverr:
            self.error(f"{transfer.describe()}: PSLVERR {transfer.pslverr}, expected "
                       f"{expected.pslverr} ({'busy' if busy else 'idle'})")
        if not transfer.write and expected.data is not None \
                and (transfer.prdata ^ expected.data) & expected.mask:
            self.error(f"{transfer.describe()}: read {transfer.prdata:#010x}, expected "
                       f"{expected.data:#010x} under mask {expected.mask:#010x}")
        self.mirror.apply(transfer, busy)

    def check_phase(self):
        errors = list(self.errors)
        for component in (self.parent.apb.monitor, self.parent.pulses, self.parent.mode_exit):
            errors += component.errors
        if self.parent.x_monitor is not None:
            errors += [str(event) for event in self.parent.x_monitor.events]
        assert not errors, f"{len(errors)} scoreboard errors, first: {errors[0]}"


# Four-state X monitor


@dataclass
class UnknownEvent:
    cycle: int
    signal: str
    bits: int

    def __str__(self):
        return f"{self.signal} has X or Z in bits {self.bits:#x} at edge {self.cycle}"


class XMonitor(uvm_component):
    """Reports X or Z at the MISR input when it updates, in the MISR state, and on the
    block's outputs, in every cycle outside reset.

    The MISR input counts only in a cycle in which cmp_misr_valid is high, because the
    MISR takes it only then. cut_so is left out, because the X cells of the CUT unload X
    by design and masking is the block's job. Runs only in a four-state simulator, and
    on a gate-level netlist checks the outputs alone.
    """

    OUTPUTS = ("PREADY", "PSLVERR", "PRDATA", "chan_out", "chan_strobe", "cut_si", "cut_se",
               "cut_clk", "cut_test_mode", "cut_tp_ctrl_en", "cut_tp_obs_en", "rst_req", "irq",
               "tdo", "tdo_en")

    def build_phase(self):
        self.events = []
        self.cycles = 0
        self.valid_cycles = 0
        self.golden_written = set()
        self.unwritten_golden_reads = 0
        self.scan_out_unknown_cycles = 0

    def clear(self):
        events, self.events = self.events, []
        return events

    def misr_events(self):
        return [event for event in self.events if event.signal.startswith("cmp_misr_in")
                or event.signal == "misr_state"]

    def note(self, signal, bits):
        event = UnknownEvent(current_cycle(), signal, bits)
        if len(self.events) < 20:
            self.logger.error(str(event))
        self.events.append(event)

    async def run_phase(self):
        await power_on_reset()
        dut = cocotb.top
        block = dut.u_lbist
        internal = not gate_level()
        if not internal:
            self.logger.info("gate-level netlist, X checked on the block's outputs only")
        while True:
            await FallingEdge(dut.clk)
            if not read_value(dut.rst_n) or unknown_bits(dut.rst_n):
                continue
            self.cycles += 1

            # Check the MISR as it is sampled at the next edge
            if internal:
                self.check_misr(block)
            if unknown_bits(dut.cut_so):
                self.scan_out_unknown_cycles += 1

            # Check the outputs
            for name in self.OUTPUTS:
                bits = unknown_bits(getattr(dut, name))
                if bits and not (name == "PRDATA" and self.unwritten_golden_read()):
                    self.note(name, bits)

    def check_misr(self, block):
        valid = block.cmp_misr_valid
        if unknown_bits(valid):
            self.note("cmp_misr_valid", 1)
        elif read_value(valid):
            self.valid_cycles += 1
            bits = unknown_bits(block.cmp_misr_in)
            if bits:
                self.note("cmp_misr_in", bits)
        bits = unknown_bits(block.misr_state)
        if bits:
            self.note("misr_state", bits)

    def unwritten_golden_read(self):
        """A golden entry reads X until it is written, because the RAM is not reset."""
        dut = cocotb.top
        if read_value(dut.PWRITE) or not read_value(dut.PREADY):
            return False
        addr = read_value(dut.PADDR) & 0xFFFC
        if not regs.in_golden_window(addr) or addr in self.golden_written:
            return False
        self.unwritten_golden_reads += 1
        return True

    def write_seen(self, transfer):
        """Record a golden word that a completed write stored."""
        addr = transfer.addr & 0xFFFC
        if transfer.write and not transfer.pslverr and regs.in_golden_window(addr):
            self.golden_written.add(addr)


# Environment


class BdfEnv(uvm_env):
    def build_phase(self):
        global clock_origin_ps, power_on
        clock_origin_ps = int(get_sim_time("ps"))
        power_on = Event()
        self.params = ConfigDB().get(self, "", "PARAMS")
        self.apb = ApbAgent("apb", self)
        self.reset_controller = ResetResponder("reset_controller", self)
        self.cut = CutMonitor("cut", self)
        self.pulses = PulseMonitor("pulses", self)
        self.mode_exit = ModeExitMonitor("mode_exit", self)
        self.channels = ChannelDriver("channels", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.x_monitor = XMonitor("x_monitor", self) if four_state() else None
        self.twin = None

    def start_of_simulation_phase(self):
        self.twin = TwinComparator()

    def connect_phase(self):
        self.apb.monitor.ap.connect(self.scoreboard.fifo.analysis_export)
        self.regs = Registers(self.apb.sequencer)

    async def bring_up(self):
        """Start the clock and take the block through power-on reset."""
        dut = cocotb.top
        dut.rst_ack.value = 0
        dut.func_rst_n.value = 0
        dut.twin_check_en.value = 0
        dut.chan_in.value = 0
        dut.func_ce.value = 0
        dut.func_we.value = 0
        dut.func_addr.value = 0
        dut.func_wdata.value = 0
        dut.tms.value = 1
        dut.tdi.value = 0

        # Quiet the sensor and the supply monitor before the reset
        # A test that follows another in one simulation finds the toggle where that test left
        # it, and a level held through rst_n is the unit's starting copy, not a conversion.
        dut.mon_temp_code.value = 0
        dut.mon_temp_toggle.value = 0
        dut.mon_vdd_warn.value = 0

        # Hold both resets high and both clocks off for one period before the reset
        # Every variable starts from a random value, and an asynchronous reset that
        # starts low acts only at the next clock edge, so both resets get a falling edge.
        # The clocks start one period later, when the reset has reached every flop.
        dut.rst_n.value = 1
        dut.trst_n.value = 1
        dut.clk.value = 0
        dut.tck.value = 0
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.rst_n.value = 0
        dut.trst_n.value = 0
        power_on.set()
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.tb_clocks_on.value = 1
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=True)
        await wait_cycles(4)
        dut.rst_n.value = 1
        dut.func_rst_n.value = (1 << len(dut.func_rst_n)) - 1
        await wait_cycles(3)
