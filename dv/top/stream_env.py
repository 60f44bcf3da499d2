# Two-die streaming scan environment

import bisect
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from pyuvm import uvm_component, uvm_env

from dv.model import stream

# ssn_clk and every die's clk run at 64 MHz from one reference
PERIOD_PS = 15625
HIGH_PS = 7812
LOW_PS = PERIOD_PS - HIGH_PS

# Phase of each die's clk after ssn_clk, and the largest jitter of any edge
DIE_PHASES_PS = (3900, 11300)
JITTER_PS = 250
DIES = 2


def now():
    return int(get_sim_time("ps"))


def value_of(handle):
    value = handle.value
    if not value.is_resolvable:
        return 0
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


# Clocks


class DieClock:
    """One die's clk: ssn_clk's period, a phase of its own and a bounded jitter on every
    edge that does not accumulate."""

    def __init__(self, handle, origin_ps, seed):
        self.handle = handle
        self.origin = origin_ps
        self.rng = random.Random(seed)
        self.rising = []
        self.running = True

    def nominal(self, edge):
        return self.origin + edge * PERIOD_PS

    def nominal_cycle(self, time_ps):
        """Nearest nominal edge to a time, within one cycle of the real one."""
        return round((time_ps - self.origin) / PERIOD_PS)

    def cycle_at(self, time_ps):
        """Index of the last rising edge at or before a time."""
        return bisect.bisect_right(self.rising, time_ps) - 1

    @property
    def edge(self):
        return len(self.rising) - 1

    def edge_time(self, edge):
        return self.rising[edge]

    async def run(self):
        edge = 0
        self.handle.value = 0
        while self.running:
            rise = self.nominal(edge) + self.rng.randint(-JITTER_PS, JITTER_PS)
            await Timer(rise - now(), unit="ps")
            self.handle.value = 1
            self.rising.append(rise)
            fall = self.nominal(edge) + HIGH_PS + self.rng.randint(-JITTER_PS, JITTER_PS)
            await Timer(fall - now(), unit="ps")
            self.handle.value = 0
            edge += 1


class Bus:
    """ssn_clk and the tester: drives die 0's input and captures die 1's output.

    Everything happens at the falling edge: the output read there is what a next node
    samples at the rising edge before, and the input written there is sampled at the
    next rising edge.
    """

    def __init__(self, dut, origin_ps):
        self.dut = dut
        self.origin = origin_ps
        self.width = len(dut.ssn_data_in)
        self.edge = -1
        self.sync_edge = None
        self.builder = None
        self.assembler = None
        self.format = None
        self.pending_sync = False

    def edge_time(self, edge):
        return self.origin + edge * PERIOD_PS

    def start_stream(self, packet_format, monitors):
        """Send a sync cycle at the next edge and packets after it."""
        self.builder = stream.PacketBuilder(packet_format)
        self.assembler = stream.PacketAssembler(packet_format, monitors)
        self.format = packet_format
        self.pending_sync = True

    def stop_stream(self):
        self.sync_edge = None
        self.builder = None
        self.assembler = None

    def bus_cycle(self, edge):
        """Bus cycle, counted from cycle 0 of packet 0, that die 0 samples at an edge."""
        return edge - self.sync_edge - 1

    def die_edge(self, die, bus_cycle):
        """ssn_clk edge at which a die samples a bus cycle."""
        return self.sync_edge + 1 + bus_cycle + stream.NODE_DELAY * die

    async def run(self):
        dut = self.dut
        dut.ssn_clk.value = 0
        dut.ssn_data_in.value = 0
        await Timer(self.origin - now(), unit="ps")
        while True:
            # Rising edge
            self.edge += 1
            dut.ssn_clk.value = 1
            await Timer(HIGH_PS, unit="ps")

            # Capture what a node after die 1 samples at this edge
            lanes = value_of(dut.ssn_data_out)
            if self.sync_edge is not None and self.assembler is not None:
                cycle = self.edge - self.sync_edge - 1 - stream.NODE_DELAY * DIES
                if cycle >= 0:
                    self.assembler.push(lanes)

            # Drive the cycle that die 0 samples at the next edge
            next_edge = self.edge + 1
            if self.pending_sync:
                self.pending_sync = False
                self.sync_edge = next_edge
                dut.ssn_data_in.value = 1
            elif self.sync_edge is not None and self.builder is not None:
                dut.ssn_data_in.value = self.builder.lanes(self.bus_cycle(next_edge))
            else:
                dut.ssn_data_in.value = 0
            dut.ssn_clk.value = 0
            await Timer(LOW_PS, unit="ps")


# APB


@dataclass
class Transfer:
    write: bool
    addr: int
    data: int
    complete_edge: int
    prdata: int
    pslverr: int


class ApbPort:
    """APB master of one die: setup and access phases driven at falling edges."""

    def __init__(self, dut, die, clock):
        self.dut = dut
        self.prefix = f"d{die}_"
        self.clock = clock

    def signal(self, name):
        return getattr(self.dut, self.prefix + name)

    @property
    def all_domains(self):
        return (1 << len(self.signal("func_rst_n"))) - 1

    def idle(self):
        for name in ("PSEL", "PENABLE", "PWRITE", "PADDR", "PWDATA", "PPROT"):
            self.signal(name).value = 0
        self.signal("PSTRB").value = 0

    async def access(self, write, addr, data=0, strb=0xF):
        clk = self.signal("clk")

        # Setup phase
        await FallingEdge(clk)
        self.signal("PSEL").value = 1
        self.signal("PENABLE").value = 0
        self.signal("PWRITE").value = int(write)
        self.signal("PADDR").value = addr
        self.signal("PWDATA").value = data if write else 0
        self.signal("PSTRB").value = strb if write else 0

        # Access phase until PREADY
        await FallingEdge(clk)
        self.signal("PENABLE").value = 1
        waits = 0
        while True:
            await ReadOnly()
            if value_of(self.signal("PREADY")):
                prdata = value_of(self.signal("PRDATA"))
                pslverr = value_of(self.signal("PSLVERR"))
                break
            waits += 1
            if waits > 64:
                raise AssertionError(f"die {self.prefix[1]}: no PREADY for {addr:#06x}")
            await FallingEdge(clk)
        await RisingEdge(clk)
        complete = self.clock.edge
        self.signal("PSEL").value = 0
        self.signal("PENABLE").value = 0
        return Transfer(write, addr, data, complete, prdata, pslverr)

    async def write(self, addr, data, strb=0xF):
        return await self.access(True, addr, data, strb)

    async def read(self, addr):
        return (await self.access(False, addr)).prdata

    async def write_all(self, pairs):
        for addr, data in pairs:
            transfer = await self.write(addr, data)
            if transfer.pslverr:
                raise AssertionError(f"die {self.prefix[1]}: write {data:#x} to {addr:#06x} "
                                     "was refused")


# Per-die logs


class EdgeLog:
    """Rising bits of a signal, by die edge, and whether it was ever high in a window."""

    def __init__(self, handle, clock):
        self.handle = handle
        self.clock = clock
        self.rises = []
        self.changes = []

    async def watch(self):
        previous = value_of(self.handle)
        while True:
            await self.handle.value_change
            value = value_of(self.handle)
            time_ps = now()
            rising = value & ~previous
            previous = value
            self.changes.append((time_ps, value))
            if rising:
                self.rises.append((self.clock.cycle_at(time_ps), rising))

    def bit_rises(self, bit, first_edge=0, last_edge=None):
        return [edge for edge, rising in self.rises if (rising >> bit) & 1
                and edge >= first_edge and (last_edge is None or edge <= last_edge)]

    def high_since(self, time_ps):
        """Times after time_ps at which the signal took a non-zero value."""
        return [t for t, value in self.changes if t >= time_ps and value]

    def value_at(self, time_ps, initial=0):
        index = bisect.bisect_right([t for t, _ in self.changes], time_ps) - 1
        return self.changes[index][1] if index >= 0 else initial


class Die(uvm_component):
    """Clock, APB port, reset responder and logs of one die."""

    def build_phase(self):
        self.index = int(self.get_name()[-1])
        self.dut = cocotb.top
        self.prefix = f"d{self.index}_"
        self.clock = None
        self.apb = None
        self.requests = []
        self.rng = random.Random(0xD1E0 + self.index)
        self.noise = True
        self.feeding = False
        self.words = []
        self.taken = []
        self.extra = 0

    def signal(self, name):
        return getattr(self.dut, self.prefix + name)

    @property
    def all_domains(self):
        return (1 << len(self.signal("func_rst_n"))) - 1

    def start_clock(self, origin_ps):
        self.clock = DieClock(self.signal("clk"), origin_ps, 0xC10C + self.index)
        self.apb = ApbPort(self.dut, self.index, self.clock)
        self.logs = {name: EdgeLog(self.signal(name), self.clock)
                     for name in ("cut_clk", "cut_se", "cut_test_mode", "chan_out",
                                  "chan_strobe", "irq", "rst_req")}
        cocotb.start_soon(self.clock.run())
        for log in self.logs.values():
            cocotb.start_soon(log.watch())
        cocotb.start_soon(self.respond())
        cocotb.start_soon(self.channel_noise())

    async def respond(self):
        """Answer rst_req with rst_ack and hold the CUT in reset while acknowledging."""
        rst_req = self.signal("rst_req")
        while True:
            await RisingEdge(rst_req)
            self.requests.append(self.clock.edge)
            for _ in range(self.rng.randint(2, 10)):
                await RisingEdge(self.signal("clk"))
            self.signal("rst_ack").value = 1
            self.signal("func_rst_n").value = 0
            if value_of(rst_req):
                await FallingEdge(rst_req)
            for _ in range(self.rng.randint(2, 10)):
                await RisingEdge(self.signal("clk"))
            self.signal("rst_ack").value = 0
            self.signal("func_rst_n").value = self.all_domains

    def feed(self, words):
        """Present words on chan_in in pin mode, one in each cycle in which chan_strobe is
        high, and noise at every other time."""
        self.words = list(words)
        self.taken = []
        self.extra = 0
        self.feeding = True

    def stop_feed(self):
        self.feeding = False

    async def channel_noise(self):
        """chan_in carries noise, which a block in stream mode must ignore, or the words of a
        pin-mode run."""
        width = len(self.signal("chan_in"))
        clk = self.signal("clk")
        count = 0
        while True:
            await FallingEdge(clk)

            # Present the word for the edge that ends a strobe cycle
            if self.feeding and value_of(self.signal("chan_strobe")):
                if len(self.taken) < len(self.words):
                    word = self.words[len(self.taken)]
                    self.taken.append(self.clock.edge + 1)
                else:
                    self.extra += 1
                    word = self.rng.getrandbits(width)
                self.signal("chan_in").value = word
                continue

            # Change the noise every seventh cycle
            count += 1
            if count % 7 == 0:
                self.signal("chan_in").value = self.rng.getrandbits(width) if self.noise else 0

    def edge_time(self, edge):
        return self.clock.edge_time(edge)


class StreamEnv(uvm_env):
    def build_phase(self):
        self.dut = cocotb.top
        self.dies = [Die(f"die{index}", self) for index in range(DIES)]

    async def bring_up(self):
        """Start the clocks and take both dies through power-on reset."""
        dut = self.dut
        for die in self.dies:
            for name in ("rst_ack", "PSEL", "PENABLE", "PWRITE", "PADDR", "PWDATA", "PSTRB",
                         "PPROT", "chan_in", "tdi"):
                die.signal(name).value = 0
            die.signal("func_rst_n").value = 0
            die.signal("tms").value = 1
            die.signal("tck").value = 0
            die.signal("clk").value = 0
            die.signal("rst_n").value = 1
            die.signal("trst_n").value = 1
        dut.ssn_clk.value = 0
        dut.ssn_data_in.value = 0

        # Give both resets a falling edge with the clocks held off
        await Timer(PERIOD_PS, unit="ps")
        for die in self.dies:
            die.signal("rst_n").value = 0
            die.signal("trst_n").value = 0
        await Timer(PERIOD_PS, unit="ps")
        dut.u_die0.tb_clocks_on.value = 1
        dut.u_die1.tb_clocks_on.value = 1
        start = now() + PERIOD_PS
        self.bus = Bus(dut, start)
        cocotb.start_soon(self.bus.run())
        for die, phase in zip(self.dies, DIE_PHASES_PS):
            die.start_clock(start + phase)
        await Timer(8 * PERIOD_PS, unit="ps")
        for die in self.dies:
            die.signal("rst_n").value = 1
            die.signal("trst_n").value = 1
            die.signal("func_rst_n").value = die.all_domains
        await Timer(4 * PERIOD_PS, unit="ps")

    def write_edge(self, die_index, field, packet_format, start_edge):
        """w of a packet's word at one die, in clk cycles from the start of the run."""
        bus, die = self.bus, self.dies[die_index]

        def edge_of(packet):
            ssn_edge = bus.die_edge(die_index, packet_format.write_cycle(field, packet) - 1) + 1
            return die.clock.nominal_cycle(bus.edge_time(ssn_edge)) - start_edge
        return edge_of

    def next_packet(self, lead_cycles=4):
        """First packet whose first cycle the tester has not yet sent."""
        bus = self.bus
        cycle = bus.bus_cycle(bus.edge + 1 + lead_cycles)
        return max(0, -(-cycle // bus.format.packet_cycles))

