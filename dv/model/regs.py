# Register map

from dataclasses import dataclass, field
from typing import List, Optional

ID_VALUE = 0xBDF00100
START_KEY = 0x53545254
ABORT_KEY = 0x41425254

# Global registers
ID = 0x0000
PARAM0 = 0x0004
PARAM1 = 0x0008
PARAM2 = 0x000C
PARAM3 = 0x0010
PARAM4 = 0x0014
PARAM5 = 0x0018
CTRL = 0x0020
RUN_CFG = 0x0024
STATUS = 0x0028
STICKY = 0x002C
IRQ_EN = 0x0030
ERROR_INFO = 0x0034
PATTERN_LIVE = 0x0038
SHIFT_CFG = 0x0040
TIMEOUT = 0x0044

# Session list words
SESSION_BASE = 0x0400
SESSION_STRIDE = 0x40
SESS_CTRL = 0x00
PATTERNS = 0x04
RESEED = 0x08
CHECKPOINT = 0x0C
BASES = 0x10
PULSE_COUNT = 0x14
PULSE_START = 0x18
MASK_SEED_LO = 0x1C
MASK_SEED_HI = 0x20
XSLICE0 = 0x24
DIAG = 0x34
MBIST = 0x38
MEM_SET = 0x3C

# Result record words
RESULT_BASE = 0x0800
RESULT_STRIDE = 0x20
RES_STATUS = 0x00
FAIL_INTERVAL = 0x04
FAIL_PATTERN = 0x08
FAIL_SIG_LO = 0x0C
FAIL_SIG_HI = 0x10
LAST_SIG_LO = 0x14
LAST_SIG_HI = 0x18
INTERVALS = 0x1C

# Tables
SEED_BASE = 0x1000
STATIC_MASK_BASE = 0x2000
TP_CTRL_BASE = 0x3000
TP_OBS_BASE = 0x3020
TP_STRIDE = 0x40
GOLDEN_BASE = 0x4000
MEM_BASE = 0x6000
MEM_STRIDE = 0x20

# Stream window
STREAM_BASE = 0x7000
STREAM_CTRL = 0x7000
STREAM_NODE = 0x7004
STREAM_STATUS = 0x7008
STREAM_RX_COUNT = 0x700C
STREAM_TX_COUNT = 0x7010
STREAM_END = 0x7014

# Throttle window
THR_BASE = 0x7400
THR_CTRL = 0x7400
THR_TH_LOW = 0x7404
THR_TH_HIGH = 0x7408
THR_HOLD = 0x740C
THR_STATUS = 0x7410
THR_RUN = 0x7414
THR_ADDED = 0x7418
THR_END = 0x741C
THR_STATUS_RESET = 0x03800000
THR_LIVE = (THR_STATUS, THR_RUN, THR_ADDED)

# Memory result window words
MEM_STATUS = 0x00
MEM_FIRST_FAIL = 0x04
SHADOW_ROWS_LO = 0x08
SHADOW_ROWS_HI = 0x0C
SHADOW_COLS = 0x10
APPLIED_ROWS_LO = 0x14
APPLIED_ROWS_HI = 0x18
APPLIED_COLS = 0x1C
MEM_WINDOW_WORDS = 8
MEM_FIRST_RW_WORD = 5
MEM_WINDOW_NAMES = ("MEM_STATUS", "MEM_FIRST_FAIL", "SHADOW_ROWS_LO", "SHADOW_ROWS_HI",
                    "SHADOW_COLS", "APPLIED_ROWS_LO", "APPLIED_ROWS_HI", "APPLIED_COLS")
REPAIR_COLS_WRITABLE = 0x7F | 0x7F << 8 | 0xF << 16 | 0x3 << 20

# STICKY and IRQ_EN bits
STICKY_DONE = 1 << 0
STICKY_FAIL = 1 << 1
STICKY_ABORTED = 1 << 2
STICKY_TIMEOUT = 1 << 3
STICKY_CONFIG_ERROR = 1 << 4
STICKY_HANDSHAKE_TIMEOUT = 1 << 5
STICKY_MEM_REPAIRED = 1 << 6
STICKY_STREAM_ERROR = 1 << 7
STICKY_THERMAL = 1 << 8
STICKY_MASK = 0x1FF
STICKY_WIDTH = 9

# STATUS fields
STATUS_BUSY = 1 << 0
STATUS_TEST_MODE = 1 << 1
STATUS_FROM_TAP = 1 << 2
STATUS_RST_REQ = 1 << 3
STATUS_SCOPE = 1 << 12
STATUS_DOMAIN_LSB = 13

# RUN_CFG fields
RUN_SESSIONS_MASK = 0xF
RUN_SCOPE = 1 << 8
RUN_DOMAIN_LSB = 12
RUN_DOMAIN_MASK = 0x7 << RUN_DOMAIN_LSB

SCOPE_CHIP = 0
SCOPE_DOMAIN = 1

SEQ_STATES = {
    0: "idle", 1: "check", 2: "enter", 3: "setup", 4: "run",
    5: "drain", 6: "stop", 7: "request", 8: "release", 9: "wait",
}

ABORT_NONE = 0
ABORT_KEY_SOURCE = 1
ABORT_TAP_RESET = 2
ABORT_TIMEOUT = 3
ABORT_STREAM_ERROR = 4
ABORT_THERMAL = 5

# STREAM_CTRL, STREAM_NODE and STREAM_STATUS fields
STREAM_SOURCE = 1 << 0
STREAM_NODE_ENABLE = 1 << 1
STREAM_RX_ENABLE = 1 << 0
STREAM_TX_ENABLE = 1 << 1
STREAM_PACKET_LSB = 8
STREAM_OFFSET_LSB = 16
STREAM_OFFSET_WIDTH = 13
STREAM_OVERRUN = 1 << 0
STREAM_IN_STEP = 1 << 1
STREAM_NODE_ON = 1 << 2
STREAM_COUNT_WIDTH = 24

# THR_CTRL fields
THR_ENABLE = 1 << 0
THR_SUPPLY_LEVEL_LSB = 4
THR_GAP_1_LSB = 8
THR_GAP_2_LSB = 16
THR_MAX_AGE_LSB = 24
THR_FIELD_LSB_HIGH = 16

# THR_STATUS and THR_RUN fields
THR_FLAGS_LSB = 16
THR_CRITICAL = 1 << 19
THR_WARN = 1 << 20
THR_SUPPLY_ON = 1 << 21
THR_VALID = 1 << 22
THR_STALE = 1 << 23
THR_LEVEL_LSB = 24
THR_CRIT_REQ = 1 << 27
THR_THROTTLED = 1 << 8
TEMP_WIDTH_DEFAULT = 10

MODE_BIST = 0
MODE_TOPUP = 1
MODE_RERUN = 2
MODE_MEMORY = 3

# Memory modes of a memory session
MEM_MODE_TEST = 0
MEM_MODE_REPAIR = 1
MEM_MODE_LOAD = 2

DIV_VALUES = {0: 2, 1: 4, 2: 8}
FILL_HOLD = {0: None, 1: "1/2", 2: "3/4", 3: "7/8", 4: "15/16"}

NUM_XSLICES = 8
XSLICE_VALID = 1 << 15
XSLICE_INDEX_MASK = 0x1FFF

RO, WO, RW, RW1C = "RO", "WO", "RW", "RW1C"


def bits(width):
    return (1 << width) - 1


def _field(value, low, width):
    return (value >> low) & bits(width)


def _hi(value, width):
    """Upper word of a wide value, zero when the width fits in 32 bits."""
    return (value >> 32) & bits(max(0, width - 32))


# Register descriptions


@dataclass(frozen=True)
class Register:
    name: str
    access: str
    reset: Optional[int]
    writable: int
    index: Optional[int] = None

    @property
    def readable(self):
        return self.access != WO


def _param_words(params):
    p = params
    return {
        PARAM0: p["NUM_CHAINS"] | p["NUM_CHANNELS"] << 16 | p["NUM_DOMAINS"] << 24,
        PARAM1: p["MAX_CHAIN_LEN"] | p["PRPG_WIDTH"] << 16 | p["MISR_WIDTH"] << 24,
        PARAM2: p["NUM_SESSIONS"] | p["NUM_SEEDS"] << 8 | p["GOLDEN_DEPTH"] << 16,
        PARAM3: p["NUM_TP_CTRL"] | p["NUM_TP_OBS"] << 16,
    }


def _param4_word(params):
    return _memory_param(params, "NUM_MEMS") | _memory_param(params, "MBIST_ADDR_WIDTH") << 8 \
        | _memory_param(params, "MBIST_PIPE") << 16 | params.get("SSN_WIDTH", 8) << 24


def _memory_param(params, name):
    if name not in params:
        raise KeyError(f"block parameter {name} is missing, the memory BIST registers need it")
    return params[name]


def _session_register(offset, session, params):
    width = params["PRPG_WIDTH"]
    writable = {
        SESS_CTRL: 0x3 | 0xFF << 8 | 0x7 << 16 | 1 << 20 | 0x7F << 24,
        PATTERNS: bits(24),
        RESEED: bits(24),
        CHECKPOINT: bits(24),
        BASES: bits(6) | bits(10) << 16,
        PULSE_COUNT: bits(16),
        PULSE_START: bits(32),
        MASK_SEED_LO: bits(min(32, width)),
        MASK_SEED_HI: bits(max(0, width - 32)),
        DIAG: bits(3) | bits(16) << 16,
        MBIST: bits(2) | bits(4) << 4 | bits(4) << 8,
        MEM_SET: bits(16),
    }
    for word in range(4):
        writable[XSLICE0 + 4 * word] = (XSLICE_INDEX_MASK | XSLICE_VALID) * 0x10001
    names = {
        SESS_CTRL: "SESS_CTRL", PATTERNS: "PATTERNS", RESEED: "RESEED",
        CHECKPOINT: "CHECKPOINT", BASES: "BASES", PULSE_COUNT: "PULSE_COUNT",
        PULSE_START: "PULSE_START", MASK_SEED_LO: "MASK_SEED_LO",
        MASK_SEED_HI: "MASK_SEED_HI", DIAG: "DIAG", MBIST: "MBIST", MEM_SET: "MEM_SET",
    }
    for word in range(4):
        names[XSLICE0 + 4 * word] = f"XSLICE{word}"
    if offset not in writable:
        return None
    return Register(f"SESSION{session}.{names[offset]}", RW, 0, writable[offset], session)


def _result_register(offset, session):
    names = {
        RES_STATUS: "RES_STATUS", FAIL_INTERVAL: "FAIL_INTERVAL", FAIL_PATTERN: "FAIL_PATTERN",
        FAIL_SIG_LO: "FAIL_SIG_LO", FAIL_SIG_HI: "FAIL_SIG_HI", LAST_SIG_LO: "LAST_SIG_LO",
        LAST_SIG_HI: "LAST_SIG_HI", INTERVALS: "INTERVALS",
    }
    return Register(f"RESULT{session}.{names[offset]}", RO, 0, 0, session)


def lookup(address, params):
    """Describe the register at a byte address, or None when it is unmapped."""
    address &= 0xFFFC
    p = params

    # Global registers
    params_words = _param_words(p)
    globals_map = {
        ID: Register("ID", RO, ID_VALUE, 0),
        PARAM0: Register("PARAM0", RO, params_words[PARAM0], 0),
        PARAM1: Register("PARAM1", RO, params_words[PARAM1], 0),
        PARAM2: Register("PARAM2", RO, params_words[PARAM2], 0),
        PARAM3: Register("PARAM3", RO, params_words[PARAM3], 0),
        CTRL: Register("CTRL", WO, 0, 0),
        RUN_CFG: Register("RUN_CFG", RW, 0, RUN_SESSIONS_MASK | RUN_SCOPE | RUN_DOMAIN_MASK),
        STATUS: Register("STATUS", RO, 0, 0),
        STICKY: Register("STICKY", RW1C, 0, STICKY_MASK),
        IRQ_EN: Register("IRQ_EN", RW, 0, bits(STICKY_WIDTH)),
        ERROR_INFO: Register("ERROR_INFO", RO, 0, 0),
        PATTERN_LIVE: Register("PATTERN_LIVE", RO, 0, 0),
        SHIFT_CFG: Register("SHIFT_CFG", RW, 0x0110, bits(2) | bits(4) << 4 | bits(4) << 8),
        TIMEOUT: Register("TIMEOUT", RW, 0, bits(24)),
    }
    if address == PARAM4:
        return Register("PARAM4", RO, _param4_word(p), 0)
    if address == PARAM5:
        return Register("PARAM5", RO, temp_width(p), 0)
    if address < SESSION_BASE:
        return globals_map.get(address)

    # Session list
    if address < RESULT_BASE:
        session, offset = divmod(address - SESSION_BASE, SESSION_STRIDE)
        if session >= p["NUM_SESSIONS"]:
            return None
        return _session_register(offset, session, p)

    # Result records
    if address < SEED_BASE:
        session, offset = divmod(address - RESULT_BASE, RESULT_STRIDE)
        if session >= p["NUM_SESSIONS"]:
            return None
        return _result_register(offset, session)

    # Seed table
    if address < STATIC_MASK_BASE:
        entry, offset = divmod(address - SEED_BASE, 8)
        if entry >= p["NUM_SEEDS"]:
            return None
        width = p["PRPG_WIDTH"]
        if offset == 0:
            return Register(f"SEED{entry}_LO", RW, 0, bits(min(32, width)), entry)
        return Register(f"SEED{entry}_HI", RW, 0, bits(max(0, width - 32)), entry)

    # Static chain mask
    if address < TP_CTRL_BASE:
        word = (address - STATIC_MASK_BASE) // 4
        chains = p["NUM_CHAINS"] - 32 * word
        if chains <= 0:
            return None
        return Register(f"STATIC_MASK{word}", RW, 0, bits(min(32, chains)), word)

    # Test point enables
    if address < GOLDEN_BASE:
        session, offset = divmod(address - TP_CTRL_BASE, TP_STRIDE)
        if session >= p["NUM_SESSIONS"]:
            return None
        kind, count = ("TP_CTRL", p["NUM_TP_CTRL"]) if offset < 0x20 else ("TP_OBS", p["NUM_TP_OBS"])
        word = (offset % 0x20) // 4
        points = count - 32 * word
        if points <= 0:
            return None
        return Register(f"SESSION{session}.{kind}{word}", RW, 0, bits(min(32, points)), session)

    # Throttle and stream windows
    if address >= THR_BASE:
        return _throttle_register(address, p)
    if address >= STREAM_BASE:
        return STREAM_REGISTERS.get(address)

    # Memory result windows
    if address >= MEM_BASE:
        memory, offset = divmod(address - MEM_BASE, MEM_STRIDE)
        if memory >= _memory_param(p, "NUM_MEMS"):
            return None
        word = offset // 4
        name = f"MEM{memory}.{MEM_WINDOW_NAMES[word]}"
        if word < MEM_FIRST_RW_WORD:
            return Register(name, RO, 0, 0, memory)
        writable = REPAIR_COLS_WRITABLE if offset == APPLIED_COLS else bits(32)
        return Register(name, RW, 0, writable, memory)

    # Golden table
    entry, offset = divmod(address - GOLDEN_BASE, 8)
    if entry >= p["GOLDEN_DEPTH"]:
        return None
    width = p["MISR_WIDTH"]
    half = "LO" if offset == 0 else "HI"
    writable = bits(min(32, width)) if offset == 0 else bits(max(0, width - 32))
    return Register(f"GOLDEN{entry}_{half}", RW, None, writable, entry)


STREAM_REGISTERS = {
    STREAM_CTRL: Register("STREAM_CTRL", RW, 0, STREAM_SOURCE | STREAM_NODE_ENABLE),
    STREAM_NODE: Register("STREAM_NODE", RW, 0, STREAM_RX_ENABLE | STREAM_TX_ENABLE
                          | bits(8) << STREAM_PACKET_LSB
                          | bits(STREAM_OFFSET_WIDTH) << STREAM_OFFSET_LSB),
    STREAM_STATUS: Register("STREAM_STATUS", RO, 0, 0),
    STREAM_RX_COUNT: Register("STREAM_RX_COUNT", RO, 0, 0),
    STREAM_TX_COUNT: Register("STREAM_TX_COUNT", RO, 0, 0),
}


def temp_width(params):
    return params.get("TEMP_WIDTH", TEMP_WIDTH_DEFAULT)


def _throttle_register(address, params):
    code = bits(temp_width(params))
    registers = {
        THR_CTRL: Register("THR_CTRL", RW, 0, THR_ENABLE | bits(2) << THR_SUPPLY_LEVEL_LSB
                           | bits(8) << THR_GAP_1_LSB | bits(8) << THR_GAP_2_LSB
                           | bits(8) << THR_MAX_AGE_LSB),
        THR_TH_LOW: Register("THR_TH_LOW", RW, 0, code | code << THR_FIELD_LSB_HIGH),
        THR_TH_HIGH: Register("THR_TH_HIGH", RW, 0, code | code << THR_FIELD_LSB_HIGH),
        THR_HOLD: Register("THR_HOLD", RW, 0, code | bits(16) << THR_FIELD_LSB_HIGH),
        THR_STATUS: Register("THR_STATUS", RO, THR_STATUS_RESET, 0),
        THR_RUN: Register("THR_RUN", RO, 0, 0),
        THR_ADDED: Register("THR_ADDED", RO, 0, 0),
    }
    return registers.get(address)


def status_scope_bits(run=None):
    """STATUS bits 15:12 of a run in progress, zero while idle or in a whole-chip run."""
    if run is None:
        return 0
    run = as_globals(run)
    if not run.one_domain:
        return 0
    return STATUS_SCOPE | (run.domain & 7) << STATUS_DOMAIN_LSB


def status_test_mode(domain_test):
    """STATUS bit 1 from the cut_domain_test bits."""
    return STATUS_TEST_MODE if domain_test else 0


def in_golden_window(address):
    return GOLDEN_BASE <= (address & 0xFFFC) < MEM_BASE


def in_mem_window(address):
    return MEM_BASE <= (address & 0xFFFC) < STREAM_BASE


def mem_window_address(memory, offset=0):
    return MEM_BASE + MEM_STRIDE * memory + offset


# Configuration records


@dataclass
class Session:
    """One entry of the session list, in field units."""

    mode: int = MODE_BIST
    domains: int = 0
    fill: int = 0
    dynamic_masking: int = 0
    init: int = 0
    patterns: int = 0
    reseed: int = 0
    checkpoint: int = 0
    seed_base: int = 0
    golden_base: int = 0
    pulse_count: List[int] = field(default_factory=lambda: [1] * 8)
    pulse_start: List[int] = field(default_factory=lambda: [0] * 8)
    mask_seed: int = 0
    xslices: List[Optional[int]] = field(default_factory=lambda: [None] * NUM_XSLICES)
    diag_session: int = 0
    diag_interval: int = 0
    tp_ctrl: int = 0
    tp_obs: int = 0
    channel_words: Optional[List[List[int]]] = None
    mbist_mode: int = 0
    algorithm: int = 0
    backgrounds: int = 0
    mem_set: int = 0

    def domain_list(self):
        return [d for d in range(8) if (self.domains >> d) & 1]

    def valid_xslices(self):
        return [index for index in self.xslices if index is not None]

    def words(self, params):
        """Session list words as {offset: value}."""
        width = params["PRPG_WIDTH"]
        words = {
            SESS_CTRL: (self.mode & 3) | (self.domains & 0xFF) << 8 | (self.fill & 7) << 16
            | (self.dynamic_masking & 1) << 20 | (self.init & 0x7F) << 24,
            PATTERNS: self.patterns & bits(24),
            RESEED: self.reseed & bits(24),
            CHECKPOINT: self.checkpoint & bits(24),
            BASES: (self.seed_base & bits(6)) | (self.golden_base & bits(10)) << 16,
            PULSE_COUNT: 0,
            PULSE_START: 0,
            MASK_SEED_LO: self.mask_seed & bits(min(32, width)),
            MASK_SEED_HI: _hi(self.mask_seed, width),
            DIAG: (self.diag_session & 7) | (self.diag_interval & bits(16)) << 16,
            MBIST: (self.mbist_mode & 3) | (self.algorithm & 0xF) << 4
            | (self.backgrounds & 0xF) << 8,
            MEM_SET: self.mem_set & bits(16),
        }
        for d in range(8):
            if not 1 <= self.pulse_count[d] <= 4:
                raise ValueError(f"COUNT_{d} must be 1 to 4, got {self.pulse_count[d]}")
            words[PULSE_COUNT] |= (self.pulse_count[d] - 1) << (2 * d)
            words[PULSE_START] |= (self.pulse_start[d] & 0xF) << (4 * d)
        entries = list(self.xslices) + [None] * (NUM_XSLICES - len(self.xslices))
        for word in range(4):
            value = 0
            for half in range(2):
                index = entries[2 * word + half]
                if index is not None:
                    value |= (XSLICE_VALID | (index & XSLICE_INDEX_MASK)) << (16 * half)
            words[XSLICE0 + 4 * word] = value
        return words

    @classmethod
    def from_words(cls, words, tp_ctrl=0, tp_obs=0):
        """Decode {offset: value} read back from the session list."""
        get = lambda offset: words.get(offset, 0)
        ctrl = get(SESS_CTRL)
        xslices = []
        for word in range(4):
            value = get(XSLICE0 + 4 * word)
            for half in range(2):
                entry = (value >> (16 * half)) & 0xFFFF
                xslices.append(entry & XSLICE_INDEX_MASK if entry & XSLICE_VALID else None)
        return cls(
            mode=_field(ctrl, 0, 2), domains=_field(ctrl, 8, 8), fill=_field(ctrl, 16, 3),
            dynamic_masking=_field(ctrl, 20, 1), init=_field(ctrl, 24, 7),
            patterns=_field(get(PATTERNS), 0, 24), reseed=_field(get(RESEED), 0, 24),
            checkpoint=_field(get(CHECKPOINT), 0, 24),
            seed_base=_field(get(BASES), 0, 6), golden_base=_field(get(BASES), 16, 10),
            pulse_count=[_field(get(PULSE_COUNT), 2 * d, 2) + 1 for d in range(8)],
            pulse_start=[_field(get(PULSE_START), 4 * d, 4) for d in range(8)],
            mask_seed=get(MASK_SEED_LO) | get(MASK_SEED_HI) << 32,
            xslices=xslices,
            diag_session=_field(get(DIAG), 0, 3), diag_interval=_field(get(DIAG), 16, 16),
            tp_ctrl=tp_ctrl, tp_obs=tp_obs,
            mbist_mode=_field(get(MBIST), 0, 2), algorithm=_field(get(MBIST), 4, 4),
            backgrounds=_field(get(MBIST), 8, 4), mem_set=_field(get(MEM_SET), 0, 16),
        )


@dataclass
class Globals:
    """Global fields and tables of a run."""

    sessions: int = 1
    div_sel: int = 0
    se_pre: int = 1
    se_post: int = 1
    timeout: int = 0
    irq_en: int = 0
    seeds: List[int] = field(default_factory=list)
    static_mask: int = 0
    goldens: List[Optional[int]] = field(default_factory=list)
    scope: int = SCOPE_CHIP
    domain: int = 0

    @property
    def div(self):
        return DIV_VALUES.get(self.div_sel)

    @property
    def one_domain(self):
        return bool(self.scope & 1)

    def run_cfg(self):
        return (self.sessions & RUN_SESSIONS_MASK) | (self.scope & 1) << 8 \
            | (self.domain & 7) << RUN_DOMAIN_LSB

    def shift_cfg(self):
        return (self.div_sel & 3) | (self.se_pre & 0xF) << 4 | (self.se_post & 0xF) << 8

    def seed(self, index):
        return self.seeds[index] if index < len(self.seeds) else 0


def as_session(value):
    return value if isinstance(value, Session) else Session(**value)


def as_globals(value):
    return value if isinstance(value, Globals) else Globals(**value)


# Write sequences


def session_writes(session, index, params):
    """(address, data) pairs that program one session list entry and its test points."""
    session = as_session(session)
    base = SESSION_BASE + SESSION_STRIDE * index
    writes = [(base + offset, value) for offset, value in sorted(session.words(params).items())]
    for kind_base, count, value in ((TP_CTRL_BASE, params["NUM_TP_CTRL"], session.tp_ctrl),
                                    (TP_OBS_BASE, params["NUM_TP_OBS"], session.tp_obs)):
        for word in range((count + 31) // 32):
            writes.append((kind_base + TP_STRIDE * index + 4 * word, (value >> (32 * word)) & bits(32)))
    return writes


def wide_writes(base, index, value, width):
    """Low and high word of a seed or golden entry."""
    address = base + 8 * index
    return [(address, value & bits(min(32, width))), (address + 4, _hi(value, width))]


def global_writes(run, params):
    """(address, data) pairs for the global fields, seeds, static mask and goldens."""
    run = as_globals(run)
    writes = [
        (RUN_CFG, run.run_cfg()),
        (SHIFT_CFG, run.shift_cfg()),
        (TIMEOUT, run.timeout & bits(24)),
        (IRQ_EN, run.irq_en & bits(STICKY_WIDTH)),
    ]
    for index, seed in enumerate(run.seeds[:params["NUM_SEEDS"]]):
        writes += wide_writes(SEED_BASE, index, seed, params["PRPG_WIDTH"])
    for word in range((params["NUM_CHAINS"] + 31) // 32):
        writes.append((STATIC_MASK_BASE + 4 * word, (run.static_mask >> (32 * word)) & bits(32)))
    for index, golden in enumerate(run.goldens[:params["GOLDEN_DEPTH"]]):
        if golden is not None:
            writes += wide_writes(GOLDEN_BASE, index, golden, params["MISR_WIDTH"])
    return writes


# Result records


@dataclass
class ResultRecord:
    ran: bool = False
    fail: bool = False
    aborted: bool = False
    fail_interval: int = 0
    fail_pattern: int = 0
    fail_signature: int = 0
    last_signature: int = 0
    intervals: int = 0
    repaired: bool = False

    def words(self):
        """The eight record words in address order."""
        return [
            int(self.ran) | int(self.fail) << 1 | int(self.aborted) << 2 | int(self.repaired) << 3,
            self.fail_interval & bits(16),
            self.fail_pattern & bits(24),
            self.fail_signature & bits(32),
            (self.fail_signature >> 32) & bits(32),
            self.last_signature & bits(32),
            (self.last_signature >> 32) & bits(32),
            self.intervals & bits(16),
        ]

    @classmethod
    def from_words(cls, words):
        if len(words) != 8:
            raise ValueError(f"a result record has 8 words, got {len(words)}")
        return cls(
            ran=bool(words[0] & 1), fail=bool(words[0] & 2), aborted=bool(words[0] & 4),
            fail_interval=words[1] & bits(16), fail_pattern=words[2] & bits(24),
            fail_signature=words[3] | words[4] << 32, last_signature=words[5] | words[6] << 32,
            intervals=words[7] & bits(16), repaired=bool(words[0] & 8),
        )


def result_address(session, offset=0):
    return RESULT_BASE + RESULT_STRIDE * session + offset


def error_info_word(code, session, abort_source):
    return (code & 0xFF) | (session & 7) << 8 | (abort_source & 7) << 12


def decode_error_info(word):
    return {"code": word & 0xFF, "session": (word >> 8) & 7, "abort_source": (word >> 12) & 7}


# Stream configuration


@dataclass
class StreamConfig:
    """STREAM_CTRL and STREAM_NODE in field units, with the node's overrun flag."""

    source: int = 0
    node_enable: int = 0
    receive: int = 0
    transmit: int = 0
    packet_cycles: int = 1
    offset: int = 0
    overrun: int = 0

    @property
    def stream_mode(self):
        return bool(self.source)

    def ctrl_word(self):
        return (self.source & 1) | (self.node_enable & 1) << 1

    def node_word(self):
        if not 1 <= self.packet_cycles <= 256:
            raise ValueError(f"PACKET_CYCLES must be 1 to 256, got {self.packet_cycles}")
        return (self.receive & 1) | (self.transmit & 1) << 1 \
            | (self.packet_cycles - 1) << STREAM_PACKET_LSB \
            | (self.offset & bits(STREAM_OFFSET_WIDTH)) << STREAM_OFFSET_LSB

    @classmethod
    def from_words(cls, ctrl, node, status=0):
        return cls(source=ctrl & 1, node_enable=(ctrl >> 1) & 1, receive=node & 1,
                   transmit=(node >> 1) & 1,
                   packet_cycles=_field(node, STREAM_PACKET_LSB, 8) + 1,
                   offset=_field(node, STREAM_OFFSET_LSB, STREAM_OFFSET_WIDTH),
                   overrun=status & STREAM_OVERRUN)


def stream_writes(stream):
    """STREAM_NODE and then STREAM_CTRL, the order in which the node can be enabled."""
    return [(STREAM_NODE, stream.node_word()), (STREAM_CTRL, stream.ctrl_word())]


# Throttle configuration


@dataclass
class ThrottleConfig:
    """The four configuration words of the throttle window in field units."""

    enable: int = 0
    supply_level: int = 0
    gap_1: int = 0
    gap_2: int = 0
    max_age: int = 0
    th_1: int = 0
    th_2: int = 0
    th_3: int = 0
    th_crit: int = 0
    hyst: int = 0
    supply_hold: int = 0

    def thresholds(self):
        return (self.th_1, self.th_2, self.th_3)

    def gap(self, level):
        return {1: self.gap_1, 2: self.gap_2}.get(level, 0)

    def words(self, params):
        """{address: value} of THR_CTRL, THR_TH_LOW, THR_TH_HIGH and THR_HOLD."""
        code = bits(temp_width(params))
        high = THR_FIELD_LSB_HIGH
        return {
            THR_CTRL: (self.enable & 1) | (self.supply_level & 3) << THR_SUPPLY_LEVEL_LSB
            | (self.gap_1 & 0xFF) << THR_GAP_1_LSB | (self.gap_2 & 0xFF) << THR_GAP_2_LSB
            | (self.max_age & 0xFF) << THR_MAX_AGE_LSB,
            THR_TH_LOW: (self.th_1 & code) | (self.th_2 & code) << high,
            THR_TH_HIGH: (self.th_3 & code) | (self.th_crit & code) << high,
            THR_HOLD: (self.hyst & code) | (self.supply_hold & bits(16)) << high,
        }

    @classmethod
    def from_words(cls, words):
        get = lambda address: words.get(address, 0)
        ctrl, high = get(THR_CTRL), THR_FIELD_LSB_HIGH
        return cls(enable=ctrl & 1, supply_level=_field(ctrl, THR_SUPPLY_LEVEL_LSB, 2),
                   gap_1=_field(ctrl, THR_GAP_1_LSB, 8), gap_2=_field(ctrl, THR_GAP_2_LSB, 8),
                   max_age=_field(ctrl, THR_MAX_AGE_LSB, 8),
                   th_1=_field(get(THR_TH_LOW), 0, 16), th_2=_field(get(THR_TH_LOW), high, 16),
                   th_3=_field(get(THR_TH_HIGH), 0, 16),
                   th_crit=_field(get(THR_TH_HIGH), high, 16),
                   hyst=_field(get(THR_HOLD), 0, 16),
                   supply_hold=_field(get(THR_HOLD), high, 16))


def throttle_writes(config, params):
    """The configuration words in address order, THR_CTRL last so that the enable comes
    with the thresholds already in place."""
    words = config.words(params)
    return [(address, words[address]) for address in (THR_TH_LOW, THR_TH_HIGH, THR_HOLD, THR_CTRL)]
