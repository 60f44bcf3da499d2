"""Sequencer unit bench"""

import random
from dataclasses import dataclass, field, replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_NS = 10

# Encodings from the interface specification
DIV_BY_SELECT = {0: 2, 1: 4, 2: 8}
ABORT_KEY = 1
ABORT_TAP_RESET = 2
ABORT_TIMEOUT = 3
STATE_IDLE = 0
STATE_RELEASE = 8
CAPTURE_SLOTS = 16
TIMEOUT_UNIT = 1024
HANDSHAKE_LIMIT = 65536
TAIL_CYCLES = 4
# Shift periods of the stand-in raw unload, which the sequencer does not see
RAW_UNLOAD_PERIODS = 5
SYNC_EDGES = 2
# Entry and exit edges of a run of one domain, counted from E and Y
ENTRY_CLOSE = 2
ENTRY_TEST = 3
ENTRY_SCAN = 4
EXIT_UNISOLATE = 2
EXIT_END_REQUEST = 3

CONTROL_OUTPUTS = [
    "busy", "test_mode", "tap_started", "rst_req", "state", "session", "pattern",
    "sess_sel", "seed_index", "evt_done", "evt_aborted", "evt_timeout", "evt_cfg_error",
    "cfg_code", "cfg_session", "evt_hs_timeout", "abort_source", "res_clear", "res_ran",
    "res_aborted", "res_mem_fail", "res_mem_repaired", "sess_start", "mb_start", "mb_abort",
    "stop", "scan_on", "gates_open", "tp_load", "tp_clear",
    "load_first", "interval_end", "reseed_next", "interval", "load_last", "ff_load", "ff_step",
    "scope", "scope_domain", "domain_run", "domain_test", "iso", "rst_domains",
]
FIELD_OUTPUTS = [
    "div_sel", "se_pre", "se_post", "nslot", "window", "domains", "pulse_count", "pulse_start",
    "mode", "init", "fill", "dyn_mask", "mask_seed", "xslice", "golden_base",
]
SESSION_INPUTS = [
    "mode", "domains", "fill", "dyn_mask", "init", "patterns", "reseed", "checkpoint",
    "seed_base", "golden_base", "pulse_count", "pulse_start", "mask_seed", "xslice",
    "diag_session", "diag_interval", "mem_mode", "mem_algorithm", "mem_backgrounds", "mem_set",
]


def progress(message):
    print(f"[seq] {message}", flush=True)


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


@dataclass
class Params:
    max_chain_len: int = 8
    num_channels: int = 2
    num_domains: int = 2
    prpg_width: int = 32
    num_sessions: int = 4
    num_seeds: int = 8
    golden_depth: int = 32
    num_mems: int = 4
    num_tp_ctrl: int = 16
    num_tp_obs: int = 16

    def tp_ctrl_domain(self, point):
        return tp_domain(point, self.num_domains, TP_CTRL_OFFSET)

    def tp_obs_domain(self, point):
        return tp_domain(point, self.num_domains, TP_OBS_OFFSET)

    def generics(self):
        return {
            "MAX_CHAIN_LEN": self.max_chain_len,
            "NUM_CHANNELS": self.num_channels,
            "NUM_DOMAINS": self.num_domains,
            "PRPG_WIDTH": self.prpg_width,
            "NUM_SESSIONS": self.num_sessions,
            "NUM_SEEDS": self.num_seeds,
            "GOLDEN_DEPTH": self.golden_depth,
            "NUM_MEMS": self.num_mems,
        }

    @classmethod
    def from_dut(cls, dut):
        return cls(
            max_chain_len=int(dut.MAX_CHAIN_LEN.value),
            num_channels=int(dut.NUM_CHANNELS.value),
            num_domains=int(dut.NUM_DOMAINS.value),
            prpg_width=int(dut.PRPG_WIDTH.value),
            num_sessions=int(dut.NUM_SESSIONS.value),
            num_seeds=int(dut.NUM_SEEDS.value),
            golden_depth=int(dut.GOLDEN_DEPTH.value),
            num_mems=int(dut.NUM_MEMS.value),
            num_tp_ctrl=int(dut.NUM_TP_CTRL.value),
            num_tp_obs=int(dut.NUM_TP_OBS.value),
        )


# Test point domain tables of the bench builds, staggered so that neighbours differ
TP_CTRL_OFFSET = 1
TP_OBS_OFFSET = 2


def tp_domain(point, num_domains, offset):
    return (3 * point + offset) % num_domains


def tp_domain_parameter(count, num_domains, offset):
    """Packed 768-bit table of 3-bit entries, as a Verilog literal."""
    value = 0
    for point in range(count):
        value |= tp_domain(point, num_domains, offset) << (3 * point)
    return f"768'h{value:x}"


def domain_points(count, domain_of, domain):
    """Enable mask of the points of one domain."""
    return sum(1 << point for point in range(count) if domain_of(point) == domain)


@dataclass
class Session:
    mode: int = 0
    domains: int = 0b1
    fill: int = 0
    dyn_mask: int = 0
    init: int = 0
    patterns: int = 3
    reseed: int = 0
    checkpoint: int = 0
    seed_base: int = 0
    golden_base: int = 0
    pulse_count: int = 0
    pulse_start: int = 0
    mask_seed: int = 0
    xslice: int = 0
    diag_session: int = 0
    diag_interval: int = 0
    mem_mode: int = 0
    mem_algorithm: int = 0
    mem_backgrounds: int = 0
    mem_set: int = 0
    tp_ctrl: int = 0
    tp_obs: int = 0

    def count(self, domain):
        return ((self.pulse_count >> (2 * domain)) & 0x3) + 1

    def start(self, domain):
        return (self.pulse_start >> (4 * domain)) & 0xF

    def xslice_entries(self):
        entries = []
        for index in range(8):
            entry = (self.xslice >> (16 * index)) & 0xFFFF
            entries.append((bool(entry >> 15), entry & 0x1FFF))
        return entries


@dataclass
class RunConfig:
    sessions: list = field(default_factory=list)
    run_sessions: int = 1
    div_sel: int = 0
    se_pre: int = 1
    se_post: int = 1
    timeout: int = 0
    scope: int = 0
    domain: int = 0

    def session(self, index):
        if index < len(self.sessions):
            return self.sessions[index]
        return Session(domains=0, patterns=0)


# Expectations from the specification

def expected_check(cfg, params):
    """Return the configuration error code and session, (0, 0) for a pass."""
    count = cfg.run_sessions
    if count == 0 or count > params.num_sessions:
        return 1, 0
    if cfg.div_sel == 3:
        return 2, 0
    if cfg.se_pre == 0:
        return 3, 0
    if cfg.se_post == 0:
        return 4, 0
    if cfg.scope and cfg.domain >= params.num_domains:
        return 25, 0
    for index in range(count):
        sess = cfg.session(index)
        if cfg.scope:
            code = scope_code(sess, cfg, params)
            if code:
                return code, index
        if sess.mode == 3:
            code = memory_code(sess, params)
            if code:
                return code, index
            continue
        if sess.mode == 2:
            # A re-run checks its target's fields as a BIST session's, under its own index
            if sess.diag_session >= params.num_sessions or \
                    cfg.session(sess.diag_session).mode != 0:
                return 14, index
            target = cfg.session(sess.diag_session)
            code = session_code(target, params)
            if code:
                return code, index
            if sess.diag_interval >= interval_count(target):
                return 15, index
            continue
        code = session_code(sess, params)
        if code:
            return code, index
    return 0, 0


def scope_code(sess, cfg, params):
    """Code 26 to 28 of a session in a run of one domain, 0 when it passes them."""
    if sess.mode != 0:
        return 26
    if sess.domains != 1 << cfg.domain:
        return 27
    ctrl = [p for p in range(params.num_tp_ctrl) if (sess.tp_ctrl >> p) & 1]
    obs = [p for p in range(params.num_tp_obs) if (sess.tp_obs >> p) & 1]
    if any(params.tp_ctrl_domain(p) != cfg.domain for p in ctrl) or \
            any(params.tp_obs_domain(p) != cfg.domain for p in obs):
        return 28
    return 0


def memory_code(sess, params):
    """First failing code of a memory session, 0 when none fails; its other fields are ignored."""
    if sess.mem_mode == 3:
        return 5
    if sess.mem_set == 0 or sess.mem_set >> params.num_mems:
        return 16
    if sess.mem_mode in (0, 1) and sess.mem_algorithm > 2:
        return 17
    if sess.mem_mode in (0, 1) and sess.mem_backgrounds == 0:
        return 18
    return 0


def interval_count(sess):
    return 1 if sess.checkpoint == 0 else ceil_div(sess.patterns, sess.checkpoint)


def check_budget(cfg):
    """Cycles that the configuration check may take."""
    reruns = sum(1 for index in range(cfg.run_sessions) if cfg.session(index).mode == 2)
    return 8 + 8 * cfg.run_sessions + 32 * reruns


def session_code(sess, params):
    """First failing code 6 to 13 of a BIST or top-up session, 0 when none fails."""
    if sess.patterns == 0:
        return 6
    if sess.domains == 0 or sess.domains >> params.num_domains:
        return 7
    in_set = [d for d in range(8) if (sess.domains >> d) & 1]
    if any(sess.start(d) + sess.count(d) > CAPTURE_SLOTS for d in in_set):
        return 8
    seeds_used = 1 if sess.reseed == 0 else ceil_div(sess.patterns, sess.reseed)
    if sess.mode == 0 and sess.seed_base + seeds_used > params.num_seeds:
        return 9
    if sess.golden_base + interval_count(sess) > params.golden_depth:
        return 10
    if sess.fill > 4:
        return 11
    if sess.mode == 1 and sess.init > 64:
        return 12
    if sess.dyn_mask and any(valid and slice_index >= params.max_chain_len
                             for valid, slice_index in sess.xslice_entries()):
        return 13
    return 0


def rerun_span(rerun, cfg):
    """Target session and the patterns p0 to p1 - 1 that a re-run session applies."""
    target = cfg.session(rerun.diag_session)
    if target.checkpoint == 0:
        return target, 0, target.patterns
    first = rerun.diag_interval * target.checkpoint
    return target, first, min(first + target.checkpoint, target.patterns)


def rerun_seed(target, first):
    """Seed index loaded by the fast-forward and the patterns stepped after it."""
    if target.reseed == 0:
        return target.seed_base, first
    return target.seed_base + first // target.reseed, first % target.reseed


def applied_session(sess, cfg):
    """The fields that a session runs with: a re-run's are its target's, in mode 2."""
    return replace(cfg.session(sess.diag_session), mode=2) if sess.mode == 2 else sess


def init_effective(sess, cfg, params):
    if sess.init:
        return sess.init
    return min(ceil_div(params.prpg_width, params.num_channels), 4 * DIV_BY_SELECT[cfg.div_sel])


def slot_count(sess, params):
    return max(sess.start(d) + sess.count(d)
               for d in range(params.num_domains) if (sess.domains >> d) & 1)


def window_length(sess, cfg, params):
    half = DIV_BY_SELECT[cfg.div_sel] // 2
    length = cfg.se_pre + slot_count(sess, params) + max(cfg.se_post, half)
    if sess.mode == 1:
        length = max(length, init_effective(sess, cfg, params))
    return length


def expected_fields(sess, cfg, params):
    return {
        "div_sel": cfg.div_sel,
        "se_pre": cfg.se_pre,
        "se_post": cfg.se_post,
        "nslot": slot_count(sess, params),
        "window": window_length(sess, cfg, params),
        "domains": sess.domains & ((1 << params.num_domains) - 1),
        "pulse_count": sess.pulse_count,
        "pulse_start": sess.pulse_start,
        "mode": sess.mode,
        "init": init_effective(sess, cfg, params),
        "fill": sess.fill,
        "dyn_mask": sess.dyn_mask,
        "mask_seed": sess.mask_seed & ((1 << params.prpg_width) - 1),
        "xslice": sess.xslice,
        "golden_base": sess.golden_base,
    }


def expected_rerun_load(target, load, last):
    """Flags of pattern `load` of a re-run whose last pattern is `last`, and its reseed."""
    reseed = target.reseed
    reseeds = reseed > 0 and (load + 1) % reseed == 0 and load < last
    flags = {"pattern": load, "interval_end": 0, "interval": 0,
             "reseed_next": int(reseeds), "load_last": int(load == last)}
    seed = target.seed_base + (load + 1) // reseed if reseeds else None
    return flags, seed


def expected_load(sess, load):
    """Per-load flags of load `load` and the seed of the reseed after it."""
    count, reseed, checkpoint = sess.patterns, sess.reseed, sess.checkpoint
    flags = {"pattern": load, "load_first": int(load == 0)}
    if load >= 1:
        interval = (load - 1) // checkpoint if checkpoint else 0
        closing = min((interval + 1) * checkpoint, count) if checkpoint else count
        flags["interval_end"] = int(load == closing)
        flags["interval"] = interval
    else:
        flags["interval_end"] = 0
    reseeds = (sess.mode == 0 and reseed > 0 and (load + 1) % reseed == 0
               and load + 1 < count)
    flags["reseed_next"] = int(reseeds)
    seed = sess.seed_base + (load + 1) // reseed if reseeds else None
    return flags, seed


# Random configurations

def random_session(rng, params, valid=True):
    domains_all = (1 << params.num_domains) - 1
    sess = Session()
    sess.domains = rng.randint(1, domains_all)
    sess.pulse_count = rng.getrandbits(16)
    sess.pulse_start = 0
    for domain in range(8):
        start = rng.randint(0, CAPTURE_SLOTS - sess.count(domain))
        sess.pulse_start |= start << (4 * domain)
    sess.patterns = rng.choice([1, 2, 3, rng.randint(1, 12)])
    sess.reseed = rng.choice([0, 1, 2, rng.randint(1, 8)])
    sess.checkpoint = rng.choice([0, 1, 3, rng.randint(1, 10)])
    seeds_used = 1 if sess.reseed == 0 else ceil_div(sess.patterns, sess.reseed)
    while seeds_used > params.num_seeds:
        sess.reseed += 1
        seeds_used = ceil_div(sess.patterns, sess.reseed)
    intervals = 1 if sess.checkpoint == 0 else ceil_div(sess.patterns, sess.checkpoint)
    while intervals > params.golden_depth:
        sess.checkpoint += 1
        intervals = ceil_div(sess.patterns, sess.checkpoint)
    sess.seed_base = rng.randint(0, params.num_seeds - seeds_used)
    sess.golden_base = rng.randint(0, params.golden_depth - intervals)
    sess.fill = rng.randint(0, 4)
    sess.dyn_mask = rng.randint(0, 1)
    sess.init = rng.choice([0, rng.randint(1, 64)])
    sess.mask_seed = rng.getrandbits(64)
    xslice = 0
    for index in range(8):
        valid_bit = rng.randint(0, 1)
        slice_index = rng.randint(0, params.max_chain_len - 1)
        xslice |= ((valid_bit << 15) | slice_index | (rng.getrandbits(2) << 13)) << (16 * index)
    sess.xslice = xslice
    if not valid:
        sess = spoil_session(rng, sess, params)
    return sess


def spoil_session(rng, sess, params):
    """Break one or more session checks at random."""
    for _ in range(rng.randint(1, 3)):
        choice = rng.randint(0, 7)
        if choice == 0:
            sess = replace(sess, mode=rng.randint(1, 3), init=rng.randint(0, 127))
            if sess.mode == 2:
                sess = spoil_rerun(rng, sess, params)
            elif sess.mode == 3:
                sess = spoil_memory(rng, sess, params)
        elif choice == 1:
            sess = replace(sess, patterns=0)
        elif choice == 2:
            outside = 0
            if params.num_domains < 8:
                outside = 1 << rng.randint(params.num_domains, 7)
            sess = replace(sess, domains=rng.choice([0, sess.domains | outside]))
        elif choice == 3:
            domain = rng.randint(0, params.num_domains - 1)
            count_field = rng.randint(1, 3)
            start = rng.randint(CAPTURE_SLOTS + 1 - (count_field + 1), 15)
            sess = replace(sess, domains=sess.domains | (1 << domain),
                           pulse_count=(sess.pulse_count & ~(0x3 << (2 * domain)))
                           | (count_field << (2 * domain)),
                           pulse_start=(sess.pulse_start & ~(0xF << (4 * domain)))
                           | (start << (4 * domain)))
        elif choice == 4:
            sess = replace(sess, seed_base=rng.randint(max(0, params.num_seeds - 1), 63),
                           reseed=rng.randint(0, 2), patterns=rng.randint(1, 20))
        elif choice == 5:
            sess = replace(sess, golden_base=rng.randint(max(0, params.golden_depth - 1), 1023),
                           checkpoint=rng.randint(0, 2), patterns=rng.randint(1, 20))
        elif choice == 6:
            sess = replace(sess, fill=rng.randint(5, 7))
        else:
            index = rng.randint(0, 7)
            entry = (1 << 15) | rng.randint(params.max_chain_len, 0x1FFF)
            xslice = (sess.xslice & ~(0xFFFF << (16 * index))) | (entry << (16 * index))
            sess = replace(sess, dyn_mask=1, xslice=xslice)
    return sess


def spoil_memory(rng, sess, params):
    """A memory session that fails one of codes 5, 16, 17 and 18, or more than one."""
    mem_all = (1 << params.num_mems) - 1
    sess = replace(sess, mem_mode=rng.randint(0, 2), mem_algorithm=rng.randint(0, 2),
                   mem_backgrounds=rng.randint(1, 15), mem_set=rng.randint(1, mem_all))
    for _ in range(rng.randint(1, 2)):
        choice = rng.randint(0, 3)
        if choice == 0:
            sess = replace(sess, mem_mode=3)
        elif choice == 1:
            outside = rng.getrandbits(16) & ~mem_all & 0xFFFF
            sess = replace(sess, mem_set=0 if not outside or rng.randint(0, 1) else
                           sess.mem_set | outside)
        elif choice == 2:
            sess = replace(sess, mem_mode=rng.randint(0, 1), mem_algorithm=rng.randint(3, 15))
        else:
            sess = replace(sess, mem_mode=rng.randint(0, 1), mem_backgrounds=0)
    return sess


def spoil_rerun(rng, sess, params):
    """A re-run session whose target or interval fails the check."""
    if rng.randint(0, 1) and params.num_sessions < 8:
        return replace(sess, diag_session=rng.randint(params.num_sessions, 7),
                       diag_interval=rng.getrandbits(16))
    # No session of this bench has 2^16 intervals, so the last interval index is always past
    return replace(sess, diag_session=rng.randint(0, params.num_sessions - 1),
                   diag_interval=0xFFFF)


def random_config(rng, params, valid=True):
    cfg = RunConfig(
        sessions=[random_session(rng, params) for _ in range(params.num_sessions)],
        run_sessions=rng.randint(1, params.num_sessions),
        div_sel=rng.randint(0, 2),
        se_pre=rng.randint(1, 15),
        se_post=rng.randint(1, 15),
    )
    if not valid:
        choice = rng.randint(0, 5)
        if choice == 0:
            cfg.run_sessions = rng.choice([0, rng.randint(params.num_sessions + 1, 15)]) \
                if params.num_sessions < 15 else 0
        elif choice == 1:
            cfg.div_sel = 3
        elif choice == 2:
            cfg.se_pre = 0
        elif choice == 3:
            cfg.se_post = 0
        else:
            index = rng.randint(0, cfg.run_sessions - 1)
            cfg.sessions[index] = spoil_session(rng, cfg.sessions[index], params)
    return cfg


# Bench

class ShiftModel:
    """Stand-in for the shift controller: load starts, stop sampling and done."""

    def __init__(self, bench):
        self.bench = bench
        self.sessions = []
        self.pending = {}
        self.active = None
        self.run_first = 0

    def schedule(self, cycle, name):
        self.pending.setdefault(cycle, set()).add(name)

    def outputs(self, cycle):
        return self.pending.pop(cycle, set())

    def observe(self, cycle, sample):
        params, cfg = self.bench.params, self.bench.cfg
        if sample["rf_start"]:
            self.run_first = len(self.sessions)
        if sample["sess_start"] and self.active is None:
            index = sample["session"]
            sess = applied_session(cfg.session(index), cfg)
            div = DIV_BY_SELECT.get(cfg.div_sel, 8)
            self.active = {
                "index": index,
                "start": cycle,
                "loads": [],
                "done": None,
                "div": div,
                "half": div // 2,
                "window": window_length(sess, cfg, params),
                "check": {},
                "rerun": sess.mode == 2,
                "complete": False,
            }
            self.sessions.append(self.active)
            # The lead-in starts two edges after the start strobe
            lead_w0 = cycle + 2
            self.gap_before(lead_w0 + self.active["window"] - self.active["half"])
            return
        session = self.active
        if session is None:
            return
        kind = session["check"].pop(cycle, None)
        if kind is None:
            return
        stop = sample["stop"]
        length = params.max_chain_len
        if kind[0] == "gap":
            first_edge = kind[1]
            after_unload = len(kind) > 2
            if after_unload:
                self.schedule(first_edge - 1, "raw_end")
            if after_unload and sample["load_last"]:
                # The tail follows the last raw unload
                session["complete"] = True
                self.finish(first_edge + session["half"] + TAIL_CYCLES)
            elif stop:
                self.finish(first_edge - 1)
            else:
                self.schedule(first_edge - 1, "load_start")
                w0 = first_edge + length * session["div"] + session["half"]
                session["loads"].append({"start": first_edge - 1, "w0": w0})
                last_slice = first_edge + (length - 1) * session["div"] - 1
                session["check"][last_slice] = ("load", first_edge, w0)
        else:
            first_edge, w0 = kind[1], kind[2]
            if stop:
                self.finish(w0 + TAIL_CYCLES)
            elif session["rerun"]:
                # The raw unload is a run of shift periods that the sequencer only waits for
                unload = RAW_UNLOAD_PERIODS * session["div"]
                self.gap_before(first_edge + length * session["div"] + session["window"] + unload,
                                after_unload=True)
            else:
                self.gap_before(first_edge + length * session["div"] + session["window"])

    def gap_before(self, first_edge, after_unload=False):
        # Sample seq_stop two edges before the load's first slice edge
        self.active["check"][first_edge - 3] = ("gap", first_edge, "raw") if after_unload else \
            ("gap", first_edge)

    def finish(self, cycle):
        self.schedule(cycle, "done")
        self.active["done"] = cycle
        self.active = None


class SeqBench:
    def __init__(self, dut, cfg, *, ack_rise=1, ack_fall=1):
        self.dut = dut
        self.params = Params.from_dut(dut)
        self.cfg = cfg
        self.ack_rise = ack_rise
        self.ack_fall = ack_fall
        self.cycle = 0
        self.in_cycle = False
        self.trace = []
        self.fields = {}
        self.scheduled = {}
        self.watchers = []
        self.shift = ShiftModel(self)
        self.ack_level = 0
        self.ack_state = "idle"
        self.ack_cycles = []
        self.written = {}
        self.handles = {name: getattr(dut, f"seq_{name}") for name in CONTROL_OUTPUTS}
        self.field_handles = {name: getattr(dut, f"seq_{name}") for name in FIELD_OUTPUTS}

    # Input drive

    def write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def at(self, cycle, name, value):
        if self.in_cycle and cycle <= self.cycle:
            raise ValueError(f"{name} scheduled for cycle {cycle}, already in cycle {self.cycle}")
        self.scheduled.setdefault(cycle, []).append((name, value))

    def pulse(self, cycle, name, length=1):
        self.at(cycle, name, 1)
        self.at(cycle + length, name, 0)

    def watch(self, callback):
        """Call callback(bench, cycle, sample) every cycle until it returns True."""
        self.watchers.append(callback)

    def drive_session_fields(self, select):
        sess = self.cfg.session(select) if select < self.params.num_sessions else \
            Session(domains=0, patterns=0)
        for name in SESSION_INPUTS:
            value = getattr(sess, name)
            if name == "mask_seed":
                value &= (1 << self.params.prpg_width) - 1
            self.write(f"rf_sess_{name}", value)
        # The regfile masks the test point words to the build
        self.write("rf_tp_ctrl", sess.tp_ctrl & ((1 << max(self.params.num_tp_ctrl, 1)) - 1))
        self.write("rf_tp_obs", sess.tp_obs & ((1 << max(self.params.num_tp_obs, 1)) - 1))

    def drive_globals(self):
        self.write("rf_run_sessions", self.cfg.run_sessions)
        self.write("rf_div_sel", self.cfg.div_sel)
        self.write("rf_se_pre", self.cfg.se_pre)
        self.write("rf_se_post", self.cfg.se_post)
        self.write("rf_timeout", self.cfg.timeout)
        self.write("rf_run_scope", self.cfg.scope)
        self.write("rf_run_domain", self.cfg.domain)

    async def reset(self, cycles=3):
        # Give rst_n a falling edge before the first clock edge
        # Every variable starts from a random value, and a reset that starts low acts only
        # at the next clock edge, where the bound checker would sample random state. The
        # checker clock stays off until the reset is asserted.
        self.write("clk", 0)
        self.write("rst_n", 1)
        for name in ["rf_start", "rf_start_tap", "rf_abort", "rf_abort_tap",
                     "tap_reset_level", "rst_ack", "shift_load_start", "shift_raw_end",
                     "shift_done", "shift_cut", "mb_done", "mb_res_fail", "mb_res_repaired",
                     "rf_ssn_source", "rf_ssn_node_en", "rf_ssn_rx_en", "rf_ssn_tx_en",
                     "rf_ssn_packet_m1", "rf_ssn_offset", "ssn_overrun", "rf_thr_enable",
                     "thr_critical", "thr_stale", "thr_crit_req"]:
            self.write(name, 0)

        # Keep throttling off, with a valid code, as in every run of this bench
        self.write("thr_valid", 1)
        self.drive_globals()
        self.drive_session_fields(0)
        await Timer(CLOCK_NS, unit="ns")
        self.write("rst_n", 0)
        await Timer(CLOCK_NS, unit="ns")
        self.dut.u_clock_hold.tb_clocks_on.value = 1
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        await Timer(3, unit="ns")
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.write("rst_n", 1)
        await RisingEdge(self.dut.clk)
        self.cycle = 0

    # Cycle loop

    def read(self, handle):
        value = handle.value
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    async def run(self, cycles=None, until=None, limit=200000):
        """Run cycle by cycle; stop after `cycles` or when until(bench) is true."""
        end = self.cycle + cycles if cycles is not None else self.cycle + limit
        select = 0
        while self.cycle < end:
            cycle = self.cycle
            # Drive the inputs of this cycle
            self.in_cycle = True
            for name, value in self.scheduled.pop(cycle, []):
                self.write(name, value)
            events = self.shift.outputs(cycle)
            self.write("shift_load_start", int("load_start" in events))
            self.write("shift_raw_end", int("raw_end" in events))
            self.write("shift_done", int("done" in events))
            self.write("rst_ack", self.ack_level)
            self.drive_globals()

            await FallingEdge(self.dut.clk)
            sample = {name: self.read(handle) for name, handle in self.handles.items()}
            for name in ["rf_start", "rf_start_tap", "rf_abort", "tap_reset_level", "rst_ack",
                         "shift_load_start", "shift_done", "mb_done", "mb_res_fail",
                         "mb_res_repaired"]:
                sample[name] = self.written.get(name, 0)
            if sample["sess_start"] or sample["shift_done"]:
                self.fields[cycle] = {name: self.read(handle)
                                      for name, handle in self.field_handles.items()}
            self.trace.append(sample)
            select = sample["sess_sel"]

            # Update the models from this cycle
            self.shift.observe(cycle, sample)
            self.update_ack(cycle, sample)
            self.watchers = [w for w in self.watchers if not w(self, cycle, sample)]

            await RisingEdge(self.dut.clk)
            # The register file multiplexer shows the selection one cycle late
            self.drive_session_fields(select)
            self.cycle += 1
            self.in_cycle = False
            if until is not None and until(self):
                return
        if cycles is None:
            raise AssertionError(f"run did not finish within {limit} cycles")

    def update_ack(self, cycle, sample):
        """Reset controller: raise rst_ack after rst_req, drop it after rst_req falls."""
        if self.ack_state == "idle" and sample["rst_req"]:
            self.ack_state = "requested"
            if self.ack_rise is not None:
                self.schedule_ack(cycle + 1 + self.ack_rise, 1)
        elif self.ack_state == "acknowledged" and not sample["rst_req"]:
            self.ack_state = "released"
            if self.ack_fall is not None:
                self.schedule_ack(cycle + 1 + self.ack_fall, 0)
        elif self.ack_state == "released" and not sample["busy"]:
            self.ack_state = "idle"
        if self.ack_state == "requested" and self.ack_level:
            self.ack_state = "acknowledged"

    def schedule_ack(self, cycle, level):
        def change(bench, now, sample):
            if now + 1 >= cycle:
                bench.ack_level = level
                bench.ack_cycles.append((cycle, level))
                return True
            return False
        self.watch(change)

    def idle_after(self, start):
        return len(self.trace) > start + 1 and not self.trace[-1]["busy"] and \
            any(s["evt_done"] or s["evt_cfg_error"] for s in self.trace[start + 1:])

    async def start_run(self, *, tap=False, cycles_before=2):
        """Pulse rf_start and return the cycle in which it is high."""
        start = self.cycle + cycles_before
        self.pulse(start, "rf_start")
        if tap:
            self.pulse(start, "rf_start_tap")
        await self.run(cycles=cycles_before)
        return start

    async def run_to_idle(self, start, limit=200000):
        await self.run(until=lambda bench: bench.idle_after(start), limit=limit)
        await self.run(cycles=3)


# Checks

def cycles_where(trace, name, first=0, last=None):
    last = len(trace) if last is None else last
    return [c for c in range(first, min(last, len(trace))) if trace[c][name]]


def first_where(trace, predicate, first=0):
    for cycle in range(first, len(trace)):
        if predicate(trace[cycle]):
            return cycle
    return None


def check_check_phase(bench, start, expect):
    """Runs that end in the check, by a configuration error or an abort."""
    trace, cfg = bench.trace, bench.cfg
    end = first_where(trace, lambda s: s["evt_done"] or s["evt_cfg_error"], start + 1)
    assert end is not None, "run never ended"
    assert all(trace[c]["busy"] for c in range(start + 1, end)), "busy dropped during the check"
    assert not trace[end]["busy"], "busy still high with the end event"
    assert trace[end]["state"] == STATE_IDLE

    # No CUT-side output moves
    for cycle in range(start, min(end + 3, len(trace))):
        sample = trace[cycle]
        assert sample["gates_open"] and not sample["test_mode"] and not sample["scan_on"], \
            f"cycle {cycle}: CUT control moved during the check"
        assert not sample["domain_test"] and not sample["iso"], \
            f"cycle {cycle}: domain test mode or isolation moved during the check"
        assert not (sample["rst_req"] or sample["tp_load"] or sample["tp_clear"]
                    or sample["sess_start"] or sample["res_clear"]), \
            f"cycle {cycle}: strobe during the check"

    if expect["kind"] == "cfg_error":
        code, session = expect["code"], expect["session"]
        budget = check_budget(cfg)
        assert end - (start + 1) <= budget, f"check took {end - start - 1} > {budget} cycles"
        assert trace[end]["evt_cfg_error"] and not trace[end]["evt_done"]
        assert (trace[end]["cfg_code"], trace[end]["cfg_session"]) == (code, session), \
            f"code {trace[end]['cfg_code']} session {trace[end]['cfg_session']}, " \
            f"expected {code} session {session}"
    else:
        request = expect["request"]
        assert end <= request + 4, f"abort in the check took until cycle {end}"
        assert trace[end]["evt_done"] and not trace[end]["evt_cfg_error"]
        check_end_events(trace, end, expect["source"])
    assert len(cycles_where(trace, "evt_done", start + 1)) + \
        len(cycles_where(trace, "evt_cfg_error", start + 1)) == 1, "more than one end event"


def check_end_events(trace, end, source):
    sample = trace[end]
    assert sample["evt_done"], f"cycle {end}: no done event"
    assert sample["evt_aborted"] == int(source in (ABORT_KEY, ABORT_TAP_RESET)), \
        f"cycle {end}: aborted event {sample['evt_aborted']} for source {source}"
    assert sample["evt_timeout"] == int(source == ABORT_TIMEOUT), \
        f"cycle {end}: timeout event {sample['evt_timeout']} for source {source}"
    assert sample["abort_source"] == source, \
        f"cycle {end}: abort source {sample['abort_source']}, expected {source}"
    for cycle in (end - 1, end + 1):
        if 0 <= cycle < len(trace):
            assert not (trace[cycle]["evt_done"] or trace[cycle]["evt_aborted"]
                        or trace[cycle]["evt_timeout"]), f"cycle {cycle}: event is not a pulse"


def check_full_run(bench, start, expect):
    """Runs that pass the check: entry, sessions, loads, exit and events."""
    trace, params, cfg = bench.trace, bench.params, bench.cfg
    end = first_where(trace, lambda s: s["evt_done"] or s["evt_cfg_error"], start + 1)
    assert end is not None, "run never ended"
    assert trace[end]["evt_done"], "run ended without a done event"
    assert not trace[start]["busy"] and trace[start + 1]["busy"], \
        "busy does not rise at the edge that accepts START"
    assert all(trace[c]["busy"] for c in range(start + 1, end)), "busy dropped inside the run"
    assert not trace[end]["busy"] and trace[end]["state"] == STATE_IDLE

    abort = expect.get("abort")
    request = abort["request"] if abort and abort["effective"] else None
    pending = request + 1 if request is not None else None
    source = abort["source"] if request is not None else 0

    # Records are cleared once, when the check passes
    clears = cycles_where(trace, "res_clear", start, end)
    assert len(clears) == 1, f"res_clear pulsed {len(clears)} times"
    check_done_edge = clears[0]
    assert check_done_edge - (start + 1) <= check_budget(cfg), "check took too long"

    # Check the entry at the ports, one step per cycle. The gate enables fall at edge G,
    # test mode and the session 0 enables follow at G + 1 and scan enable at G + 2. The gate
    # enable flop follows seq_gates_open one edge later, and cut_se follows seq_scan_on.
    gates_low = first_where(trace, lambda s: not s["gates_open"], start)
    gate_edge = gates_low + 1
    test_mode_edge = first_where(trace, lambda s: s["test_mode"], start)
    scan_edge = first_where(trace, lambda s: s["scan_on"], start) + 1
    assert gates_low <= check_done_edge + 1, "gates close late after the check"
    assert test_mode_edge == gate_edge + 1, \
        f"test mode at {test_mode_edge}, gates closed at {gate_edge}"
    assert scan_edge == gate_edge + 2, f"cut_se rises at {scan_edge}, gates closed at {gate_edge}"
    tp_loads = cycles_where(trace, "tp_load", start, end)
    assert tp_loads and tp_loads[0] + 1 == test_mode_edge, \
        "session 0 test point enables are not applied with test mode"
    first_sel = cfg.session(0).diag_session if cfg.session(0).mode == 2 else 0
    assert trace[tp_loads[0] - 1]["sess_sel"] == first_sel, \
        "session 0 or its target not selected before its load"

    # Sessions in order
    starts = cycles_where(trace, "sess_start", start, end)
    shift_sessions = [record for record in bench.shift.sessions if record["start"] in starts]
    expected_count = expect.get("sessions_started", cfg.run_sessions)
    assert len(starts) == expected_count, \
        f"{len(starts)} sessions started, expected {expected_count}"
    ran = cycles_where(trace, "res_ran", start, end + 1)
    aborted = cycles_where(trace, "res_aborted", start, end + 1)
    setup_begin = test_mode_edge
    for index, (cycle, record) in enumerate(zip(starts, shift_sessions)):
        sess = cfg.session(index)
        sample = trace[cycle]
        assert sample["session"] == index, f"session {sample['session']} started, expected {index}"
        assert not sample["gates_open"] and sample["scan_on"] and sample["test_mode"]
        assert trace[cycle + 1]["sess_start"] == 0, "sess_start is not a pulse"
        fields = expected_fields(applied_session(sess, cfg), cfg, params)
        assert bench.fields[cycle] == fields, \
            f"session {index} fields {bench.fields[cycle]}, expected {fields}"
        lead_seed, selected = sess.seed_base, index
        if sess.mode == 2:
            target, first, _ = rerun_span(sess, cfg)
            lead_seed, steps = rerun_seed(target, first)
            selected = sess.diag_session
            check_fast_forward(bench, index, setup_begin, cycle, first, steps)
        else:
            assert not cycles_where(trace, "ff_load", setup_begin, cycle) and \
                not cycles_where(trace, "ff_step", setup_begin, cycle), \
                f"session {index}: fast-forward outside a re-run"
        for lead in range(cycle - 3, cycle + 2):
            assert trace[lead]["seed_index"] == lead_seed, \
                f"session {index}: seed index {trace[lead]['seed_index']} at cycle {lead}"
        if index > 0:
            assert cycle in tp_loads, f"session {index} enables not applied at its lead-in"
            assert trace[cycle - 1]["sess_sel"] == selected, f"session {index} not selected"
        setup_begin = record["done"] if record["done"] is not None else cycle
        if record["done"] is not None:
            assert bench.fields[record["done"]] == fields, f"session {index} fields moved"
        check_loads(bench, index, cycle, record, pending)
    expected_loads = 1 + max(0, len(starts) - 1)
    assert len(tp_loads) == expected_loads, \
        f"{len(tp_loads)} test point loads for {len(starts)} sessions"

    # Results
    expected_ran = expect.get("sessions_ran", cfg.run_sessions)
    assert len(ran) == expected_ran, f"{len(ran)} sessions ran, expected {expected_ran}"
    for index, cycle in enumerate(ran):
        assert trace[cycle]["session"] == index
        assert trace[cycle - 1]["shift_done"], "res_ran without shift_done"
    expected_aborted = expect.get("session_aborted")
    if expected_aborted is None:
        assert not aborted, "a session was marked aborted"
    else:
        assert len(aborted) == 1, f"{len(aborted)} aborted results"
        assert trace[aborted[0]]["session"] == expected_aborted, \
            f"session {trace[aborted[0]]['session']} aborted, expected {expected_aborted}"

    # Stop follows the abort at once
    if pending is not None and expect.get("stop_from_pending", False):
        assert trace[pending]["stop"], f"seq_stop low in cycle {pending} after the abort"

    check_chip_domains(bench, start, end)
    check_exit(bench, start, end)
    check_end_events(trace, end, source)


def check_chip_domains(bench, start, end):
    """Whole-chip runs: every domain bit follows test mode, no isolation, every domain reset."""
    every = (1 << bench.params.num_domains) - 1
    for cycle in range(start, min(end + 3, len(bench.trace))):
        sample = bench.trace[cycle]
        assert sample["domain_test"] == (every if sample["test_mode"] else 0), \
            f"cycle {cycle}: domain test {sample['domain_test']:#x} with test mode " \
            f"{sample['test_mode']}"
        assert (sample["iso"], sample["scope"], sample["scope_domain"]) == (0, 0, 0), \
            f"cycle {cycle}: isolation or scope in a whole-chip run"
        assert sample["rst_domains"] == every and sample["domain_run"] == every, \
            f"cycle {cycle}: rst_domains {sample['rst_domains']:#x} in a whole-chip run"


def check_fast_forward(bench, index, begin, sess_start, first, steps):
    """One seed load, then L steps per pattern since that seed, all before the lead-in."""
    trace, length = bench.trace, bench.params.max_chain_len
    loads = cycles_where(trace, "ff_load", begin, sess_start)
    step_cycles = cycles_where(trace, "ff_step", begin, sess_start)
    assert len(loads) == 1, f"session {index}: {len(loads)} fast-forward seed loads"
    assert len(step_cycles) == steps * length, \
        f"session {index}: {len(step_cycles)} fast-forward steps, expected {steps * length}"
    assert all(cycle > loads[0] for cycle in step_cycles), f"session {index}: step before the seed"
    # The seed index shows the seed from two cycles before the load
    assert trace[loads[0] - 1]["seed_index"] == trace[sess_start]["seed_index"], \
        f"session {index}: seed index moved after the fast-forward load"
    budget = first + steps * length + 64
    assert sess_start - begin <= budget, \
        f"session {index}: lead-in setup took {sess_start - begin} > {budget} cycles"


def check_rerun_loads(bench, index, start_cycle, record, pending):
    trace, cfg = bench.trace, bench.cfg
    target, first, end = rerun_span(cfg.session(index), cfg)
    loads = record["loads"]
    if pending is None or pending > (record["done"] or 0):
        assert len(loads) == end - first, \
            f"re-run {index}: {len(loads)} loads, expected {end - first}"
    assert len(loads) <= end - first, f"re-run {index}: too many loads"
    ends = [load["start"] for load in loads[1:]] + [record["done"]]
    for cycle in range(start_cycle, loads[0]["start"] + 1 if loads else record["done"]):
        expected = int(pending is not None and cycle >= pending)
        assert trace[cycle]["stop"] == expected, f"cycle {cycle}: stop in the lead-in"
    for load_index, (load, last) in enumerate(zip(loads, ends)):
        flags, seed = expected_rerun_load(target, first + load_index, end - 1)
        flags["load_first"] = int(load_index == 0)
        for cycle in range(load["start"] + 1, last + 1):
            sample = trace[cycle]
            for name, value in flags.items():
                assert sample[name] == value, \
                    f"re-run {index} pattern {first + load_index} cycle {cycle}: {name} " \
                    f"{sample[name]}, expected {value}"
            # The last load of a re-run is captured and unloaded, so only an abort stops it
            stop = int(pending is not None and cycle >= pending)
            assert sample["stop"] == stop, \
                f"re-run {index} pattern {first + load_index} cycle {cycle}: stop {sample['stop']}"
        if seed is not None:
            for cycle in range(load["w0"] - 4, load["w0"]):
                assert trace[cycle]["seed_index"] == seed, \
                    f"re-run {index} pattern {first + load_index}: seed index " \
                    f"{trace[cycle]['seed_index']} at cycle {cycle}, expected {seed}"


def check_loads(bench, index, start_cycle, record, pending):
    trace, cfg = bench.trace, bench.cfg
    sess = cfg.session(index)
    if sess.mode == 2:
        check_rerun_loads(bench, index, start_cycle, record, pending)
        return
    loads = record["loads"]
    if pending is None or pending > (record["done"] or 0):
        assert len(loads) == sess.patterns + 1, \
            f"session {index}: {len(loads)} loads, expected {sess.patterns + 1}"
    assert len(loads) <= sess.patterns + 1, f"session {index}: too many loads"
    ends = [load["start"] for load in loads[1:]] + [record["done"]]
    # Hold stop low in the lead-in unless an abort is pending
    for cycle in range(start_cycle, loads[0]["start"] + 1 if loads else record["done"]):
        expected = int(pending is not None and cycle >= pending)
        assert trace[cycle]["stop"] == expected, f"cycle {cycle}: stop in the lead-in"
    for load_index, (load, last) in enumerate(zip(loads, ends)):
        flags, seed = expected_load(sess, load_index)
        for cycle in range(load["start"] + 1, last + 1):
            sample = trace[cycle]
            for name, value in flags.items():
                assert sample[name] == value, \
                    f"session {index} load {load_index} cycle {cycle}: {name} {sample[name]}, " \
                    f"expected {value}"
            stop = int(load_index == sess.patterns or
                       (pending is not None and cycle >= pending))
            assert sample["stop"] == stop, \
                f"session {index} load {load_index} cycle {cycle}: stop {sample['stop']}"
        if seed is not None:
            for cycle in range(load["w0"] - 4, load["w0"]):
                assert trace[cycle]["seed_index"] == seed, \
                    f"session {index} load {load_index}: seed index " \
                    f"{trace[cycle]['seed_index']} at cycle {cycle}, expected {seed}"


def check_exit(bench, start, end):
    """Exit handshake at the ports, with the stand-in timing of the neighbours."""
    trace = bench.trace
    scan_off = first_where(trace, lambda s: not s["scan_on"],
                           first_where(trace, lambda s: s["scan_on"], start))
    se_low_edge = scan_off + 1
    request = first_where(trace, lambda s: s["rst_req"], start)
    assert request == se_low_edge + 1, \
        f"rst_req rises at {request}, cut_se low at {se_low_edge}"

    # Release at the first edge that samples the synchronized acknowledge high
    rises = [cycle for cycle, level in bench.ack_cycles if level == 1 and cycle >= request]
    assert rises, "acknowledge never rose"
    release = rises[0] + SYNC_EDGES + 1
    assert all(trace[c]["test_mode"] and trace[c]["rst_req"] for c in range(request, release)), \
        "test mode or rst_req fell before the release"
    assert not trace[release]["test_mode"], f"test mode not released at {release}"
    assert trace[release - 1]["gates_open"] and trace[release - 1]["tp_clear"], \
        "gates and test points not released with test mode"
    assert not any(trace[c]["gates_open"] for c in range(scan_off, release - 1)), \
        "gates opened before the release"
    assert cycles_where(trace, "tp_clear", start, end + 1) == [release - 1], "tp_clear not a pulse"
    assert trace[release]["rst_req"] and not trace[release + 1]["rst_req"], \
        "rst_req does not fall one edge after the release"

    # Idle at the first edge that samples the synchronized acknowledge low again
    falls = [cycle for cycle, level in bench.ack_cycles if level == 0 and cycle >= release - 2]
    assert falls, "acknowledge never fell"
    idle = max(falls[0] + SYNC_EDGES + 1, release + 1)
    assert end == idle, f"idle at {end}, expected {idle}"

    # Handshake watchdog, once per wait
    expected_hs = []
    if release > request + HANDSHAKE_LIMIT:
        expected_hs.append(request + HANDSHAKE_LIMIT)
    if idle > release + 1 + HANDSHAKE_LIMIT:
        expected_hs.append(release + 1 + HANDSHAKE_LIMIT)
    assert cycles_where(trace, "evt_hs_timeout", start, end + 1) == expected_hs, \
        f"handshake timeouts {cycles_where(trace, 'evt_hs_timeout', start, end + 1)}, " \
        f"expected {expected_hs}"


def make_rng(seed):
    return random.Random(seed)


# Runs of one domain

def check_scope_run(bench, start, expect=None):
    """Entry and exit of a run of domain D at the sequencer's ports, and its scope outputs.

    E is the edge at which a whole-chip run closes its gates, one edge after the check passes
    (res_clear). The gate enable flop follows seq_gates_open one edge later and cut_se
    follows seq_scan_on one edge later.
    """
    expect = dict(expect or {})
    trace, params, cfg = bench.trace, bench.params, bench.cfg
    domain = cfg.domain
    own = 1 << domain
    every = (1 << params.num_domains) - 1
    end = first_where(trace, lambda s: s["evt_done"] or s["evt_cfg_error"], start + 1)
    assert end is not None, "run never ended"
    assert trace[end]["evt_done"] and not trace[end]["busy"], "run ended without done"

    # Scope outputs from the START edge to the idle edge
    for cycle in range(start + 1, end):
        sample = trace[cycle]
        assert (sample["scope"], sample["scope_domain"]) == (1, domain), \
            f"cycle {cycle}: scope {sample['scope']} domain {sample['scope_domain']}"
        assert sample["domain_run"] == own and sample["rst_domains"] == own, \
            f"cycle {cycle}: domain_run {sample['domain_run']:#x} rst_domains " \
            f"{sample['rst_domains']:#x}, expected {own:#x}"
        assert not sample["test_mode"], f"cycle {cycle}: cut_test_mode high in a run of D"
        assert not (sample["domain_test"] | sample["iso"]) & ~own, \
            f"cycle {cycle}: another domain in test or isolated"
    for cycle in (start, end):
        sample = trace[cycle]
        assert (sample["scope"], sample["scope_domain"], sample["domain_run"],
                sample["rst_domains"], sample["domain_test"], sample["iso"]) == \
            (0, 0, every, every, 0, 0), f"cycle {cycle}: scope outputs not idle"

    # Entry
    clears = cycles_where(trace, "res_clear", start, end)
    assert len(clears) == 1, f"res_clear pulsed {len(clears)} times"
    entry = clears[0] + 1
    iso_edge = first_where(trace, lambda s: s["iso"], start)
    gate_edge = first_where(trace, lambda s: not s["gates_open"], start) + 1
    test_edge = first_where(trace, lambda s: s["domain_test"], start)
    scan_edge = first_where(trace, lambda s: s["scan_on"], start) + 1
    tp_edge = cycles_where(trace, "tp_load", start, end)[0] + 1
    got = {"isolate": iso_edge, "close": gate_edge, "test mode": test_edge,
           "test points": tp_edge, "scan on": scan_edge}
    want = {"isolate": entry, "close": entry + ENTRY_CLOSE, "test mode": entry + ENTRY_TEST,
            "test points": entry + ENTRY_TEST, "scan on": entry + ENTRY_SCAN}
    assert got == want, f"entry edges {got}, expected {want}"
    assert trace[iso_edge]["iso"] == own and trace[test_edge]["domain_test"] == own

    # Sessions
    starts = cycles_where(trace, "sess_start", start, end)
    expected_count = expect.get("sessions_started", cfg.run_sessions)
    assert len(starts) == expected_count, f"{len(starts)} sessions started, " \
        f"expected {expected_count}"
    for cycle in starts:
        sample = trace[cycle]
        assert sample["domain_test"] == own and sample["iso"] == own and \
            not sample["gates_open"], f"cycle {cycle}: session started outside test of D"
    ran = cycles_where(trace, "res_ran", start, end + 1)
    assert len(ran) == expect.get("sessions_ran", cfg.run_sessions), \
        f"{len(ran)} sessions ran"

    # Exit
    scan_off = first_where(trace, lambda s: not s["scan_on"], scan_edge)
    stop_edge = scan_off + 1
    request = first_where(trace, lambda s: s["rst_req"], start)
    assert request == stop_edge + 1, f"rst_req rises at {request}, cut_se low at {stop_edge}"
    release = expect.get("release")
    if release is None:
        rises = [cycle for cycle, level in bench.ack_cycles if level == 1 and cycle >= request]
        assert rises, "acknowledge never rose"
        release = rises[0] + SYNC_EDGES + 1
    assert all(trace[c]["domain_test"] == own and trace[c]["iso"] == own
               for c in range(test_edge, release)), "D left test or isolation before the release"
    assert not any(trace[c]["gates_open"] for c in range(gate_edge - 1, release - 1)), \
        "D's gate opened before the release"
    assert trace[release - 1]["gates_open"] and trace[release - 1]["tp_clear"], \
        "gate and test points not released with domain test mode"
    assert trace[release]["domain_test"] == 0, f"domain test mode not released at {release}"
    unisolate = first_where(trace, lambda s: not s["iso"], release)
    end_request = first_where(trace, lambda s: not s["rst_req"], release)
    assert (unisolate, end_request) == (release + EXIT_UNISOLATE, release + EXIT_END_REQUEST), \
        f"isolation falls at {unisolate}, rst_req at {end_request}, release at {release}"
    assert all(trace[c]["state"] == STATE_RELEASE for c in range(release, end_request)), \
        "release steps do not show state 8"
    falls = [cycle for cycle, level in bench.ack_cycles if level == 0 and cycle >= release - 2]
    assert falls, "acknowledge never fell"
    idle = max(falls[0] + SYNC_EDGES + 1, end_request)
    assert end == idle, f"idle at {end}, expected {idle}"
    return end

