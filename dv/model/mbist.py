# Memory BIST collar and controller

from dataclasses import dataclass, field
from typing import List, Optional

import numpy as np

from .mbist_bira import BiraModel
from .mbist_sram import SramModel, log2

# Command bus operations
NOP, WRITE, READ, PASS_START, PASS_END, CAPTURE, SHIFT, UPDATE = range(8)
OP_NAMES = ("NOP", "WRITE", "READ", "PASS_START", "PASS_END", "CAPTURE", "SHIFT", "UPDATE")

# Memory modes, passes and backgrounds
MODE_TEST, MODE_REPAIR, MODE_LOAD, MODE_RESERVED = range(4)
PASS_TEST, PASS_VERIFY = 0, 1
SOLID, CHECKER, ROW_STRIPE, COL_STRIPE = range(4)

# Memory status
NOT_TESTED, PASSED, REPAIRED, UNREPAIRABLE, FAILED_REPAIR, FAILED = range(6)

# Gaps in cycles
DRAIN_CYCLES = 8
RESOLVE_CYCLES = 16
CHAIN_LEAD_CYCLES = 4
END_CYCLES = 8
WINDOW_WRITE_CYCLES = 4

SEGMENT_BITS = 256
WINDOW_WORDS = 8
FAIL_COUNT_MAX = 0xFFFF

# Algorithm table: elements of (direction, operations), "w0" and "r1" style
ALGORITHMS = {
    0: ("MATS+", [("any", "w0"), ("up", "r0 w1"), ("down", "r1 w0")]),
    1: ("March C-", [("any", "w0"), ("up", "r0 w1"), ("up", "r1 w0"), ("down", "r0 w1"),
                     ("down", "r1 w0"), ("any", "r0")]),
    2: ("March SS", [("any", "w0"), ("up", "r0 r0 w0 r0 w1"), ("up", "r1 r1 w1 r1 w0"),
                     ("down", "r0 r0 w0 r0 w1"), ("down", "r1 r1 w1 r1 w0"), ("any", "r0")]),
}


def elements(algorithm):
    """[(descending, [(op, data), ...]), ...] of an algorithm."""
    result = []
    for direction, text in ALGORITHMS[algorithm][1]:
        ops = [(WRITE if token[0] == "w" else READ, int(token[1])) for token in text.split()]
        result.append((direction == "down", ops))
    return result


def ops_per_address(algorithm):
    return sum(len(ops) for _, ops in elements(algorithm))


def background_list(backgrounds):
    return [bg for bg in range(4) if (backgrounds >> bg) & 1]


def pass_length(algorithm, backgrounds, depth):
    return len(background_list(backgrounds)) * ops_per_address(algorithm) * depth


def background_bit(background, row, column):
    if background == SOLID:
        return 0
    if background == CHECKER:
        return (row + column) & 1
    if background == ROW_STRIPE:
        return row & 1
    return column & 1


def background_word(background, address, data_width, col_mux):
    """Background word of an address, bit b from its row and physical column."""
    mux_bits = log2(col_mux)
    row = address >> mux_bits
    mux = address & (col_mux - 1)
    word = 0
    for bit in range(data_width):
        word |= background_bit(background, row, bit * col_mux + mux) << bit
    return word


# Read and write stream of a pass


_PASS_CACHE = {}


def pass_ops(algorithm, backgrounds, depth):
    """Every read and write of a pass in bus order as arrays op, addr, data, background,
    element, each of length P = B * K * D."""
    key = (algorithm, backgrounds, depth)
    if key in _PASS_CACHE:
        return _PASS_CACHE[key]
    parts = {name: [] for name in ("op", "addr", "data", "background", "element")}
    addresses = np.arange(depth, dtype=np.int64)
    for background in background_list(backgrounds):
        for index, (descending, ops) in enumerate(elements(algorithm)):
            sweep = addresses[::-1] if descending else addresses
            count = len(ops)
            parts["addr"].append(np.repeat(sweep, count))
            parts["op"].append(np.tile([op for op, _ in ops], depth))
            parts["data"].append(np.tile([data for _, data in ops], depth))
            parts["background"].append(np.full(depth * count, background))
            parts["element"].append(np.full(depth * count, index))
    result = {name: np.concatenate(values).astype(np.int64) if values else np.zeros(0, np.int64)
              for name, values in parts.items()}
    for array in result.values():
        array.setflags(write=False)
    _PASS_CACHE[key] = result
    return result


# Repair words


@dataclass
class RepairWord:
    """Rows and columns of one repair register, None for a spare not in use."""

    rows: List[Optional[int]] = field(default_factory=lambda: [None] * 4)
    cols: List[Optional[int]] = field(default_factory=lambda: [None] * 2)

    def words(self):
        """ROWS_LO, ROWS_HI and COLS."""
        rows = [row or 0 for row in self.rows] + [0] * (4 - len(self.rows))
        cols = [col or 0 for col in self.cols] + [0] * (2 - len(self.cols))
        row_valid = sum(1 << i for i, row in enumerate(self.rows) if row is not None)
        col_valid = sum(1 << j for j, col in enumerate(self.cols) if col is not None)
        return [
            (rows[0] & 0xFFFF) | (rows[1] & 0xFFFF) << 16,
            (rows[2] & 0xFFFF) | (rows[3] & 0xFFFF) << 16,
            (cols[0] & 0x7F) | (cols[1] & 0x7F) << 8 | row_valid << 16 | col_valid << 20,
        ]

    @classmethod
    def from_words(cls, words, spare_rows=4, spare_cols=2, row_width=16, bit_width=7):
        """Decode three repair words, ignoring fields past the memory's spares and widths."""
        lo, hi, cols = words
        row_fields = [lo & 0xFFFF, lo >> 16 & 0xFFFF, hi & 0xFFFF, hi >> 16 & 0xFFFF]
        col_fields = [cols & 0x7F, cols >> 8 & 0x7F]
        rows = [row_fields[i] & ((1 << row_width) - 1) if cols >> (16 + i) & 1 else None
                for i in range(spare_rows)]
        col_list = [col_fields[j] & ((1 << bit_width) - 1) if cols >> (20 + j) & 1 else None
                    for j in range(spare_cols)]
        return cls(rows, col_list)


def index_width(data_width):
    """Bits of a bit number of a word, the part of a 7-bit bit field that a collar keeps."""
    return max(1, (data_width - 1).bit_length())


# Collar


@dataclass
class CollarConfig:
    addr_width: int
    data_width: int
    col_mux: int = 1
    read_latency: int = 1
    spare_rows: int = 0
    spare_cols: int = 0

    @property
    def row_width(self):
        return self.addr_width - log2(self.col_mux)

    @property
    def depth(self):
        return 1 << self.addr_width

    def check(self, bus_addr_width):
        if not 4 <= self.addr_width <= bus_addr_width:
            raise ValueError(f"ADDR_WIDTH {self.addr_width} is outside 4 to {bus_addr_width}")
        if not 4 <= self.data_width <= 128:
            raise ValueError(f"DATA_WIDTH {self.data_width} is outside 4 to 128")
        if self.col_mux not in (1, 2, 4, 8) or self.read_latency not in (1, 2):
            raise ValueError("COL_MUX must be 1, 2, 4 or 8 and READ_LATENCY 1 or 2")
        if not 0 <= self.spare_rows <= 4 or not 0 <= self.spare_cols <= 2:
            raise ValueError("SPARE_ROWS must be 0 to 4 and SPARE_COLS 0 to 2")
        if self.row_width < 1:
            raise ValueError("COL_MUX leaves no row bits")


class Collar:
    """Registers and per-operation behaviour of one collar around its memory."""

    def __init__(self, config, sram=None):
        self.config = config
        c = config
        self.sram = sram if sram is not None else SramModel(
            c.addr_width, c.data_width, c.col_mux, c.spare_rows, c.spare_cols)
        if (self.sram.addr_width, self.sram.data_width, self.sram.col_mux, self.sram.spare_rows,
                self.sram.spare_cols) != (c.addr_width, c.data_width, c.col_mux, c.spare_rows,
                                          c.spare_cols):
            raise ValueError("the SRAM model does not match its collar")
        self.bira = BiraModel(c.spare_rows, c.spare_cols)
        self._background_cache = {}
        self.reset()

    # Reset and repair registers

    def reset(self):
        c = self.config
        self.status = NOT_TESTED
        self.fail_count = 0
        self.log = None
        self.verify_fail = False
        self.applied = RepairWord([None] * c.spare_rows, [None] * c.spare_cols)
        self.shadow = RepairWord([None] * c.spare_rows, [None] * c.spare_cols)
        self.segment = 0
        self.bira.load([], [])
        self.drive_repair()

    def drive_repair(self):
        self.sram.row_repair = list(self.applied.rows)
        self.sram.col_repair = list(self.applied.cols)

    def expected(self, background, address, data):
        key = (background, address)
        word = self._background_cache.get(key)
        if word is None:
            word = background_word(background, address, self.config.data_width,
                                   self.config.col_mux)
            self._background_cache[key] = word
        return word ^ ((1 << self.config.data_width) - 1) if data else word

    # Operations

    def pass_start(self, pass_kind):
        if pass_kind == PASS_VERIFY:
            self.verify_fail = False
            return
        self.fail_count = 0
        self.log = None
        self.shadow = RepairWord(list(self.applied.rows), list(self.applied.cols))
        self.bira.load(self.applied.rows, self.applied.cols)

    def access(self, op, address, data, background, element, pass_kind, repair):
        """A WRITE or READ that reached this collar, depth already checked."""
        expected = self.expected(background, address, data)
        if op == WRITE:
            self.sram.write(address, expected)
            return
        compare = self.sram.read(address) ^ expected
        if compare:
            self.fail(address, compare, background, element, pass_kind, repair)

    def fail(self, address, compare, background, element, pass_kind, repair):
        if pass_kind == PASS_VERIFY:
            self.verify_fail = True
            return
        self.fail_count = min(self.fail_count + 1, FAIL_COUNT_MAX)
        if self.log is None:
            lowest = (compare & -compare).bit_length() - 1
            self.log = (address, lowest, element, background)
        if repair:
            self.bira.fail(address >> log2(self.config.col_mux), compare)
            self.shadow = RepairWord(list(self.bira.row_spares), list(self.bira.col_spares))

    def pass_end(self, pass_kind, repair):
        if pass_kind == PASS_VERIFY:
            if self.verify_fail and self.status in (PASSED, REPAIRED):
                self.status = FAILED_REPAIR
            return
        if repair:
            self.bira.resolve()
            self.shadow = RepairWord(list(self.bira.row_spares), list(self.bira.col_spares))
            self.applied = RepairWord(list(self.shadow.rows), list(self.shadow.cols))
            self.drive_repair()
            if self.fail_count == 0:
                self.status = PASSED
            else:
                self.status = UNREPAIRABLE if self.bira.overflow else REPAIRED
        else:
            self.status = PASSED if self.fail_count == 0 else FAILED

    def window(self):
        """The eight words that CAPTURE loads into the segment."""
        c = self.config
        log_word = 0
        if self.log is not None:
            address, bit, element, background = self.log
            log_word = (address & 0xFFFF) | (bit & 0x7F) << 16 | (element & 7) << 24 \
                | (background & 3) << 28 | 1 << 31
        words = [(self.status & 7) | (self.fail_count & 0xFFFF) << 16, log_word]
        for repair in (self.shadow, self.applied):
            clipped = RepairWord.from_words(RepairWord(repair.rows, repair.cols).words(),
                                            c.spare_rows, c.spare_cols, c.row_width,
                                            index_width(c.data_width))
            words += clipped.words()
        return words

    def capture(self):
        self.segment = pack_words(self.window())

    def update(self):
        c = self.config
        words = unpack_words(self.segment)
        repair = RepairWord.from_words(words[5:8], c.spare_rows, c.spare_cols, c.row_width,
                                       index_width(c.data_width))
        self.applied = repair
        self.shadow = RepairWord(list(repair.rows), list(repair.cols))
        self.drive_repair()
        self.status = NOT_TESTED
        self.fail_count = 0
        self.log = None


def pack_words(words):
    value = 0
    for index, word in enumerate(words):
        value |= (word & 0xFFFFFFFF) << (32 * index)
    return value


def unpack_words(value, count=WINDOW_WORDS):
    return [(value >> (32 * index)) & 0xFFFFFFFF for index in range(count)]


# Session schedule


@dataclass
class BusItem:
    """A run of bus cycles: count cycles of one operation, or a pass's reads and writes."""

    op: int
    count: int = 1
    pass_kind: int = 0
    repair: int = 0


def session_items(mode, algorithm, backgrounds, depth, num_mems):
    """Operations of a memory session in bus order, NOP runs included."""
    chain = num_mems * SEGMENT_BITS
    items = []

    def test_pass(pass_kind, repair):
        items.extend([BusItem(PASS_START, 1, pass_kind, repair),
                      BusItem(WRITE, pass_length(algorithm, backgrounds, depth), pass_kind, repair),
                      BusItem(NOP, DRAIN_CYCLES),
                      BusItem(PASS_END, 1, pass_kind, repair),
                      BusItem(NOP, RESOLVE_CYCLES)])

    if mode == MODE_LOAD:
        items += [BusItem(NOP, CHAIN_LEAD_CYCLES), BusItem(SHIFT, chain), BusItem(UPDATE),
                  BusItem(CAPTURE), BusItem(SHIFT, chain)]
        return items
    test_pass(PASS_TEST, int(mode == MODE_REPAIR))
    if mode == MODE_REPAIR:
        test_pass(PASS_VERIFY, 0)
    items += [BusItem(NOP, CHAIN_LEAD_CYCLES), BusItem(CAPTURE), BusItem(SHIFT, chain)]
    return items


@dataclass
class SessionTiming:
    """Cycle numbers relative to E0, the edge at which every cut_se falls. An operation
    in cycle k is on the bus ports between edges k and k + 1."""

    first_op: int
    chain_start: int
    last_shift: int
    end_edge: int
    pass_length: int
    depth: int


@dataclass
class MemorySessionResult:
    ran: bool = False
    aborted: bool = False
    fail: bool = False
    repaired: bool = False
    window_writes: List[tuple] = field(default_factory=list)
    received: List[int] = field(default_factory=list)
    sent: List[int] = field(default_factory=list)
    timing: Optional[SessionTiming] = None
    fail_order: List[list] = field(default_factory=list)


class MbistModel:
    """Controller, result windows and collars of the block's memories."""

    def __init__(self, params, collars):
        p = params
        self.num_mems = p["NUM_MEMS"]
        self.bus_addr_width = p["MBIST_ADDR_WIDTH"]
        self.pipe = p["MBIST_PIPE"]
        self.mem_addr_width = unpack_table(p["MEM_ADDR_WIDTH"], 5, self.num_mems)
        self.mem_domain = unpack_table(p["MEM_DOMAIN"], 3, self.num_mems)
        if not 1 <= self.num_mems <= 16 or not 4 <= self.bus_addr_width <= 16 \
                or not 1 <= self.pipe <= 4:
            raise ValueError("NUM_MEMS, MBIST_ADDR_WIDTH or MBIST_PIPE is out of range")
        if any(not 4 <= width <= self.bus_addr_width for width in self.mem_addr_width):
            raise ValueError("a MEM_ADDR_WIDTH entry is out of range")
        if self.bus_addr_width not in self.mem_addr_width:
            raise ValueError("no memory has MEM_ADDR_WIDTH equal to MBIST_ADDR_WIDTH")
        if "NUM_DOMAINS" in p and any(d >= p["NUM_DOMAINS"] for d in self.mem_domain):
            raise ValueError("a MEM_DOMAIN entry is at or above NUM_DOMAINS")
        if len(collars) != self.num_mems:
            raise ValueError(f"{self.num_mems} collars needed, {len(collars)} given")
        self.collars = [collar if isinstance(collar, Collar) else Collar(collar) for collar in collars]
        for m, collar in enumerate(self.collars):
            collar.config.check(self.bus_addr_width)
            if collar.config.addr_width != self.mem_addr_width[m]:
                raise ValueError(f"collar {m} ADDR_WIDTH differs from its MEM_ADDR_WIDTH entry")
        self.windows = [[0] * WINDOW_WORDS for _ in range(self.num_mems)]

    # Resets and register file

    def cold_reset(self):
        for collar in self.collars:
            collar.reset()
        self.windows = [[0] * WINDOW_WORDS for _ in range(self.num_mems)]

    def start(self):
        """A START that passes the configuration check clears words 0 and 1."""
        for window in self.windows:
            window[0] = 0
            window[1] = 0

    def write_repair(self, memory, repair):
        """Program words 5 to 7 of a window, as the CPU does while idle."""
        words = repair.words() if isinstance(repair, RepairWord) else list(repair)
        self.windows[memory][5:8] = words

    def applied(self, memory):
        return self.collars[memory].applied

    # Session shape

    def depth(self, mem_set):
        widths = [self.mem_addr_width[m] for m in range(self.num_mems) if (mem_set >> m) & 1]
        return 1 << max(widths)

    def run_domains(self, mode, mem_set):
        if mode == MODE_LOAD:
            return sorted(set(self.mem_domain))
        return sorted({self.mem_domain[m] for m in range(self.num_mems) if (mem_set >> m) & 1})

    def chain_domains(self):
        return sorted(set(self.mem_domain))

    def items(self, session):
        return session_items(session.mbist_mode, session.algorithm, session.backgrounds,
                             self.depth(session.mem_set), self.num_mems)

    def timing(self, session):
        items = self.items(session)
        first = self.pipe + 2
        cycle = first
        chain_start = last_shift = None
        for index, item in enumerate(items):
            if item.op == NOP and item.count == CHAIN_LEAD_CYCLES and chain_start is None \
                    and index + 1 < len(items) and items[index + 1].op in (CAPTURE, SHIFT):
                chain_start = cycle
            cycle += item.count
            if item.op == SHIFT:
                last_shift = cycle - 1
        mode = session.mbist_mode
        depth = self.depth(session.mem_set)
        length = 0 if mode == MODE_LOAD else pass_length(session.algorithm, session.backgrounds,
                                                         depth)
        return SessionTiming(first, chain_start, last_shift, last_shift + END_CYCLES, length, depth)

    def bus_cycles(self, session):
        """Every bus cycle from the first operation to the last SHIFT as arrays op, addr,
        data, background, element, pass, repair, with cycle 0 at edge E0 + MBIST_PIPE + 2."""
        columns = {name: [] for name in ("op", "addr", "data", "background", "element", "pass",
                                         "repair")}
        for item in self.items(session):
            if item.op == WRITE:
                ops = pass_ops(session.algorithm, session.backgrounds,
                               self.depth(session.mem_set))
                for name in ("op", "addr", "data", "background", "element"):
                    columns[name].append(ops[name])
                count = len(ops["op"])
            else:
                count = item.count
                columns["op"].append(np.full(count, item.op))
                for name in ("addr", "data", "background", "element"):
                    columns[name].append(np.zeros(count, np.int64))
            keep = item.op in (WRITE, READ, PASS_START, PASS_END)
            columns["pass"].append(np.full(count, item.pass_kind if keep else 0))
            columns["repair"].append(np.full(count, item.repair if keep else 0))
        return {name: np.concatenate(values).astype(np.int64) for name, values in columns.items()}

    # Session

    def run_session(self, session, stop_cycle=None, fast=True):
        """Run one memory session. stop_cycle, counted from the first operation, is the
        first bus cycle that carries no operation after an abort or timeout."""
        mem_set = session.mem_set
        selected = [m for m in range(self.num_mems) if (mem_set >> m) & 1]
        depth = self.depth(mem_set)
        result = MemorySessionResult(timing=self.timing(session))
        result.fail_order = [[] for _ in range(self.num_mems)]
        cycle = 0
        stopped = False
        shifts = 0
        statuses = []

        for item in self.items(session):
            if stop_cycle is not None and cycle >= stop_cycle:
                stopped = True
                break
            room = item.count if stop_cycle is None else min(item.count, stop_cycle - cycle)
            if item.op in (PASS_START, PASS_END):
                for m in selected:
                    collar = self.collars[m]
                    if item.op == PASS_START:
                        collar.pass_start(item.pass_kind)
                    else:
                        collar.pass_end(item.pass_kind, item.repair)
            elif item.op == WRITE:
                ops = pass_ops(session.algorithm, session.backgrounds, depth)
                for m in selected:
                    self._run_pass(m, ops, room, item.pass_kind, item.repair, fast,
                                   result.fail_order[m])
            elif item.op == CAPTURE:
                for m in selected:
                    self.collars[m].capture()
            elif item.op == UPDATE:
                for m in selected:
                    self.collars[m].update()
            elif item.op == SHIFT:
                shifts += 1
                received, sent = self._shift(room)
                result.received += received
                result.sent += sent
                if not (session.mbist_mode == MODE_LOAD and shifts == 1):
                    for index, word in enumerate(received):
                        memory = self.num_mems - 1 - index // WINDOW_WORDS
                        if (mem_set >> memory) & 1:
                            self.windows[memory][index % WINDOW_WORDS] = word
                            result.window_writes.append((memory, index % WINDOW_WORDS, word))
                            if index % WINDOW_WORDS == 0:
                                statuses.append(word & 7)
            cycle += item.count
            if room < item.count:
                stopped = True
                break

        # An abort pending before the session ends marks it aborted, even after its last SHIFT
        result.aborted = stopped or stop_cycle is not None
        result.ran = not result.aborted
        result.fail = any(status in (UNREPAIRABLE, FAILED_REPAIR, FAILED) for status in statuses)
        result.repaired = REPAIRED in statuses
        return result

    def _run_pass(self, memory, ops, count, pass_kind, repair, fast, fail_order):
        collar = self.collars[memory]
        sram = collar.sram
        collar.drive_repair()
        addresses = ops["addr"][:count]
        in_depth = addresses < collar.config.depth
        if fast:
            involved = sorted(sram.involved_addresses())
            in_depth &= np.isin(addresses, involved)
        indices = np.flatnonzero(in_depth)
        op_list = ops["op"][indices].tolist()
        addr_list = addresses[indices].tolist()
        data_list = ops["data"][indices].tolist()
        background_list_ = ops["background"][indices].tolist()
        element_list = ops["element"][indices].tolist()
        before = collar.fail_count
        for op, address, data, background, element in zip(op_list, addr_list, data_list,
                                                            background_list_, element_list):
            if op == WRITE:
                collar.sram.write(address, collar.expected(background, address, data))
                continue
            compare = sram.read(address) ^ collar.expected(background, address, data)
            if compare:
                fail_order.append((pass_kind, address, compare))
                collar.fail(address, compare, background, element, pass_kind, repair)
        return collar.fail_count - before

    def _shift(self, count):
        """Shift the whole chain by count bits. Returns the complete words received and
        the words sent, in chain order (window N - 1 word 0 first)."""
        n = self.num_mems
        total = n * SEGMENT_BITS
        chain = 0
        for m, collar in enumerate(self.collars):
            chain |= (collar.segment & ((1 << SEGMENT_BITS) - 1)) << (SEGMENT_BITS * (n - 1 - m))
        sent_value = 0
        for index in range(n):
            sent_value |= pack_words(self.windows[n - 1 - index]) << (SEGMENT_BITS * index)
        sent_bits = sent_value & ((1 << count) - 1)
        received_bits = chain & ((1 << count) - 1)
        chain = (chain >> count) | (sent_bits << (total - count))
        for m, collar in enumerate(self.collars):
            collar.segment = (chain >> (SEGMENT_BITS * (n - 1 - m))) & ((1 << SEGMENT_BITS) - 1)
        received = [(received_bits >> (32 * index)) & 0xFFFFFFFF for index in range(count // 32)]
        sent = [(sent_bits >> (32 * index)) & 0xFFFFFFFF for index in range(count // 32)]
        return received, sent


def unpack_table(value, width, count):
    """Entries of a packed parameter table, or a list given as is."""
    if isinstance(value, (list, tuple)):
        if len(value) < count:
            raise ValueError(f"table has {len(value)} entries, {count} needed")
        return list(value[:count])
    return [(value >> (width * index)) & ((1 << width) - 1) for index in range(count)]


def pack_table(entries, width):
    value = 0
    for index, entry in enumerate(entries):
        value |= entry << (width * index)
    return value
