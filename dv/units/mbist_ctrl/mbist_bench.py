"""Memory BIST controller bench: expected bus streams from the specification and the driver"""

import random
import re
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

CLOCK_PERIOD_PS = 16000
QUARTER_PS = CLOCK_PERIOD_PS // 4

# Command bus operations
NOP, WRITE, READ, PASS_START, PASS_END, CAPTURE, SHIFT, UPDATE = range(8)
OP_NAMES = ["NOP", "WRITE", "READ", "PASS_START", "PASS_END", "CAPTURE", "SHIFT", "UPDATE"]

# Memory modes and status codes
MODE_TEST, MODE_REPAIR, MODE_LOAD = 0, 1, 2
STATUS_REPAIRED = 2
STATUS_FAILS = (3, 4, 5)

# Gaps of the Sessions table and the session end
DRAIN_NOPS = 8
RESOLVE_NOPS = 16
CHAIN_LEAD_NOPS = 4
END_CYCLES = 8
SEGMENT_BITS = 256
WORDS = 8
WRITE_LIMIT = 4

# Algorithms as the specification tables them: elements and operations per address
ALGORITHMS = {
    0: ("MATS+", "⇕(w0); ⇑(r0, w1); ⇓(r1, w0)", 5),
    1: ("March C-", "⇕(w0); ⇑(r0, w1); ⇑(r1, w0); ⇓(r0, w1); ⇓(r1, w0); ⇕(r0)", 10),
    2: ("March SS", "⇕(w0); ⇑(r0, r0, w0, r0, w1); ⇑(r1, r1, w1, r1, w0); "
        "⇓(r0, r0, w0, r0, w1); ⇓(r1, r1, w1, r1, w0); ⇕(r0)", 22),
}


def progress(message):
    print(f"[mbist_ctrl] {message}", flush=True)


def parse_elements(text):
    """List of (down, [(op, data)]) from an element list of the Algorithms table."""
    elements = []
    for match in re.finditer(r"([⇕⇑⇓])\(([^)]*)\)", text):
        operations = []
        for name in match.group(2).split(","):
            name = name.strip()
            operations.append((READ if name[0] == "r" else WRITE, int(name[1])))
        elements.append((match.group(1) == "⇓", operations))
    return elements


@dataclass(frozen=True)
class Params:
    num_mems: int
    num_domains: int
    addr_width: int
    widths: tuple
    domains: tuple
    pipe: int

    def generics(self):
        width_table = sum(width << (5 * index) for index, width in enumerate(self.widths))
        domain_table = sum(domain << (3 * index) for index, domain in enumerate(self.domains))
        return {
            "NUM_MEMS": self.num_mems,
            "NUM_DOMAINS": self.num_domains,
            "MBIST_ADDR_WIDTH": self.addr_width,
            "MEM_ADDR_WIDTH": f"80'h{width_table:020X}",
            "MEM_DOMAIN": f"48'h{domain_table:012X}",
            "MBIST_PIPE": self.pipe,
        }

    def domain_mask(self, memories):
        mask = 0
        for memory in memories:
            mask |= 1 << self.domains[memory]
        return mask

    @property
    def all_memories(self):
        return list(range(self.num_mems))


@dataclass
class Session:
    mode: int
    algorithm: int = 0
    backgrounds: int = 1
    memories: tuple = (0,)
    abort_at: tuple = None  # (phase name, offset in cycles) of the abort, or None

    @property
    def mem_set(self):
        return sum(1 << memory for memory in self.memories)

    def describe(self):
        mode = ["test", "test with repair", "repair load"][self.mode]
        text = f"{mode}, memories {list(self.memories)}"
        if self.mode != MODE_LOAD:
            text += f", {ALGORITHMS[self.algorithm][0]}, backgrounds {self.backgrounds:04b}"
        if self.abort_at:
            text += f", abort {self.abort_at[0]} + {self.abort_at[1]}"
        return text


def depth(params, session):
    return 1 << max(params.widths[memory] for memory in session.memories)


def pass_length(params, session):
    backgrounds = bin(session.backgrounds).count("1")
    return backgrounds * ALGORITHMS[session.algorithm][2] * depth(params, session)


def pass_ops(params, session, verify):
    """Reads and writes of one pass, as (op, addr, data, background, element, pass, repair)."""
    repair = int(session.mode == MODE_REPAIR and not verify)
    elements = parse_elements(ALGORITHMS[session.algorithm][1])
    words = depth(params, session)
    for background in range(4):
        if not session.backgrounds >> background & 1:
            continue
        for element, (down, operations) in enumerate(elements):
            addresses = range(words - 1, -1, -1) if down else range(words)
            for address in addresses:
                for op, data in operations:
                    yield (op, address, data, background, element, int(verify), repair)


def control(op, verify=0, repair=0):
    """A bus word whose address, data, background and element are not used."""
    return (op, None, None, None, None, verify, repair)


def session_stream(params, session):
    """Expected bus words from the first operation cycle on, as (kind, word) pairs."""
    chain = params.num_mems * SEGMENT_BITS
    nop = (NOP, 0, 0, 0, 0, 0, 0)

    def test_pass(verify):
        repair = int(session.mode == MODE_REPAIR and not verify)
        yield "pass_start", control(PASS_START, int(verify), repair)
        for word in pass_ops(params, session, verify):
            yield "pass", word
        for _ in range(DRAIN_NOPS):
            yield "drain", nop
        yield "pass_end", control(PASS_END, int(verify), repair)
        for _ in range(RESOLVE_NOPS):
            yield "resolve", nop

    def chain_shift(run):
        for _ in range(chain):
            yield f"shift{run}", control(SHIFT)

    if session.mode == MODE_LOAD:
        for _ in range(CHAIN_LEAD_NOPS):
            yield "chain_lead", nop
        yield from chain_shift(0)
        yield "update", control(UPDATE)
        yield "capture", control(CAPTURE)
        yield from chain_shift(1)
        return
    yield from test_pass(False)
    if session.mode == MODE_REPAIR:
        yield from test_pass(True)
    for _ in range(CHAIN_LEAD_NOPS):
        yield "chain_lead", nop
    yield "capture", control(CAPTURE)
    yield from chain_shift(0)


def expected_kinds(params, session):
    """First cycle offset of each kind of the stream, and the stream length."""
    first = {}
    offset = 0
    length = pass_length(params, session)
    chain = params.num_mems * SEGMENT_BITS
    rows = []
    if session.mode == MODE_LOAD:
        rows = [("chain_lead", CHAIN_LEAD_NOPS), ("shift0", chain), ("update", 1),
                ("capture", 1), ("shift1", chain)]
    else:
        passes = 2 if session.mode == MODE_REPAIR else 1
        for number in range(passes):
            suffix = "" if number == 0 else "_verify"
            rows += [("pass_start" + suffix, 1), ("pass" + suffix, length),
                     ("drain" + suffix, DRAIN_NOPS), ("pass_end" + suffix, 1),
                     ("resolve" + suffix, RESOLVE_NOPS)]
        rows += [("chain_lead", CHAIN_LEAD_NOPS), ("capture", 1), ("shift0", chain)]
    for name, count in rows:
        first[name] = offset
        offset += count
    return first, offset


@dataclass
class Record:
    active: int
    done: int
    res_fail: int
    res_repaired: int
    domains: int
    mem_sel: int
    word: tuple
    chain_si: int
    win_we: int
    wr_index: int
    wr_word: int
    wdata: int


@dataclass
class Run:
    """What the bench observed of one session."""
    session: Session
    start_edge: int
    abort_edge: int = None
    records: dict = field(default_factory=dict)
    windows_before: dict = field(default_factory=dict)
    images: dict = field(default_factory=dict)
    repairs_before: dict = field(default_factory=dict)


class MbistBench:
    """Plays the sequencer and the register file windows, and records every cycle"""

    def __init__(self, dut, params, seed):
        self.dut = dut
        self.params = params
        self.rng = random.Random(seed)
        self.cycle = -1
        self.records = {}
        self.start = 0
        self.abort = 0
        widths = [1, 1, 1, 1, params.num_domains, params.num_mems, 3, params.addr_width,
                  1, 2, 3, 1, 1, 1, 1, 4, 3, 32]
        self.fields = []
        lsb = 0
        for width in widths:
            self.fields.append((lsb, (1 << width) - 1))
            lsb += width

    async def reset(self):
        dut = self.dut
        dut.clk.value = 0
        dut.rst_n.value = 1
        for name in ("seq_mb_start", "seq_mb_abort", "rf_sess_mem_mode", "rf_sess_mem_algorithm",
                     "rf_sess_mem_backgrounds", "rf_sess_mem_set", "tb_win_load",
                     "tb_image_load", "tb_index", "tb_word", "tb_data"):
            getattr(dut, name).value = 0
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.rst_n.value = 0
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.tb_clocks_on.value = 1
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        await Timer(QUARTER_PS, unit="ps")
        dut.rst_n.value = 1
        await self.tick()

    # Advance one cycle, drive the inputs for it and sample the outputs
    async def tick(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        dut.seq_mb_start.value = self.start
        dut.seq_mb_abort.value = self.abort
        await ReadOnly()
        value = int(dut.tb_observe.value)
        parts = [(value >> lsb) & mask for lsb, mask in self.fields]
        record = Record(
            active=parts[0], done=parts[1], res_fail=parts[2], res_repaired=parts[3],
            domains=parts[4], mem_sel=parts[5],
            word=(parts[6], parts[7], parts[8], parts[9], parts[10], parts[11], parts[12]),
            chain_si=parts[13], win_we=parts[14], wr_index=parts[15], wr_word=parts[16],
            wdata=parts[17])
        self.records[self.cycle] = record
        return record

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    # Bench access ports, used between sessions only
    async def poke(self, port, index, word, data):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        getattr(dut, port).value = 1
        dut.tb_index.value = index
        dut.tb_word.value = word
        dut.tb_data.value = data
        await RisingEdge(dut.clk)
        self.cycle += 1
        getattr(dut, port).value = 0

    async def peek(self, port, index, word):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        dut.tb_index.value = index
        dut.tb_word.value = word
        await Timer(1, unit="ps")
        return int(getattr(dut, port).value)

    async def read_all(self, port):
        return {(index, word): await self.peek(port, index, word)
                for index in range(self.params.num_mems) for word in range(WORDS)}

    async def load_windows(self, values):
        for (index, word), data in values.items():
            await self.poke("tb_win_load", index, word, data)

    async def load_images(self, values):
        for (index, word), data in values.items():
            await self.poke("tb_image_load", index, word, data)

    def random_image(self):
        """Collar register images with a random status in every status word."""
        image = {}
        for index in range(self.params.num_mems):
            for word in range(WORDS):
                data = self.rng.getrandbits(32)
                if word == 0:
                    data = (data & ~7) | self.rng.randrange(8)
                image[(index, word)] = data
        return image

    # Run one session from seq_mb_start to a few cycles past mb_done
    async def run_session(self, session, abort_cycle=None):
        params = self.params
        run = Run(session=session, start_edge=0)
        run.windows_before = await self.read_all("tb_win_peek")
        run.repairs_before = await self.read_all("tb_repair_peek")
        run.images = self.random_image()
        await self.load_images(run.images)
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        dut.rf_sess_mem_mode.value = session.mode
        dut.rf_sess_mem_algorithm.value = session.algorithm
        dut.rf_sess_mem_backgrounds.value = session.backgrounds
        dut.rf_sess_mem_set.value = session.mem_set
        await self.idle(2)
        self.start = 1
        await self.tick()
        self.start = 0
        run.start_edge = self.cycle + 1
        first_cycle = self.cycle

        limit = run.start_edge + params.pipe + 3 + self.stream_length(session) + END_CYCLES + 40
        while True:
            if abort_cycle is not None and self.cycle + 1 == run.start_edge + abort_cycle:
                self.abort = 1
                run.abort_edge = self.cycle + 1
            record = await self.tick()
            if record.done:
                break
            assert self.cycle < limit, f"no mb_done by cycle {self.cycle}"
        self.abort = 0
        await self.idle(3)
        run.records = {cycle: self.records[cycle] for cycle in range(first_cycle, self.cycle + 1)}
        return run

    def stream_length(self, session):
        return expected_kinds(self.params, session)[1]
