"""Sequencer and timing engine bench for stream runs"""

from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

CLOCK_NS = 10
DIV_BY_SELECT = {0: 2, 1: 4, 2: 8}
TAIL_CYCLES = 4
ENTRY_UNIT = 64
LEAD_PACKETS = 32
RX_DEPTH = 32
TX_DEPTH = 8

GLOBAL_INPUTS = ["rf_run_sessions", "rf_div_sel", "rf_se_pre", "rf_se_post", "rf_timeout",
                 "rf_ssn_source", "rf_ssn_node_en", "rf_ssn_rx_en", "rf_ssn_tx_en",
                 "rf_ssn_packet_m1", "rf_ssn_offset", "ssn_overrun"]
SESSION_INPUTS = ["mode", "domains", "init", "patterns", "reseed", "checkpoint", "seed_base",
                  "pulse_count", "pulse_start", "diag_session", "diag_interval", "mem_mode",
                  "mem_set"]


def progress(message):
    print(f"[seq-stream] {message}", flush=True)


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


@dataclass
class Params:
    max_chain_len: int
    num_chains: int
    num_channels: int
    num_domains: int
    prpg_width: int
    num_sessions: int
    num_mems: int
    ssn_width: int
    num_seeds: int
    golden_depth: int

    @classmethod
    def from_dut(cls, dut):
        return cls(*(int(getattr(dut, name).value) for name in (
            "MAX_CHAIN_LEN", "NUM_CHAINS", "NUM_CHANNELS", "NUM_DOMAINS", "PRPG_WIDTH",
            "NUM_SESSIONS", "NUM_MEMS", "SSN_WIDTH", "NUM_SEEDS", "GOLDEN_DEPTH")))

    @property
    def raw_periods(self):
        return ceil_div(self.num_chains, self.num_channels) * (self.max_chain_len + 1)


@dataclass
class Session:
    mode: int = 1
    domains: int = 0b11
    init: int = 0
    patterns: int = 2
    reseed: int = 0
    checkpoint: int = 0
    seed_base: int = 0
    pulse_count: int = 0b0101
    pulse_start: int = 0x20
    diag_session: int = 0
    diag_interval: int = 0
    mem_mode: int = 0
    mem_set: int = 1

    def slots(self, params):
        return max(((self.pulse_start >> (4 * d)) & 0xF) + ((self.pulse_count >> (2 * d)) & 3) + 1
                   for d in range(params.num_domains) if (self.domains >> d) & 1)


@dataclass
class StreamConfig:
    sessions: list = field(default_factory=list)
    div_sel: int = 1
    se_pre: int = 1
    se_post: int = 1
    timeout: int = 64
    stream: int = 1
    node_en: int = 1
    rx_en: int = 1
    tx_en: int = 1
    packet_m1: int = 1
    offset: int = 0
    overrun: int = 0

    @property
    def div(self):
        return DIV_BY_SELECT[self.div_sel]

    @property
    def packet_cycles(self):
        return self.packet_m1 + 1

    def session(self, index):
        return self.sessions[index] if index < len(self.sessions) else \
            Session(mode=0, domains=0, patterns=0)

    def applied(self, index):
        """Fields a session runs with: a re-run takes its target's, in mode 2."""
        sess = self.session(index)
        if sess.mode != 2:
            return sess
        target = self.session(sess.diag_session)
        return Session(mode=2, domains=target.domains, init=target.init,
                       patterns=target.patterns, reseed=target.reseed,
                       checkpoint=target.checkpoint, pulse_count=target.pulse_count,
                       pulse_start=target.pulse_start)

    def init_effective(self, sess, params):
        if sess.init:
            return sess.init
        return min(ceil_div(params.prpg_width, params.num_channels), 4 * self.div)

    def window(self, sess, params):
        capture = self.se_pre + sess.slots(params) + max(self.se_post, self.div // 2)
        if sess.mode == 1:
            return max(capture, self.init_effective(sess, params))
        return capture


class StreamBench:
    """Drives one run and records every event by the edge at which it takes effect."""

    def __init__(self, dut, cfg, *, supply=None, drain=None, abort_at=None, mb_done=None,
                 ack_delay=2):
        self.dut = dut
        self.cfg = cfg
        self.params = Params.from_dut(dut)
        self.supply = supply or (lambda bench, cycle: True)
        self.drain = drain or (lambda bench, cycle: True)
        self.abort_at = abort_at
        self.mb_done = mb_done or (lambda bench, cycle: False)
        self.ack_delay = ack_delay
        self.cycle = 0
        self.events = {}
        self.ack_level = 0
        self.ack_change = None
        self.debug = None

    def note(self, name, edge):
        self.events.setdefault(name, []).append(edge)

    def edges(self, name):
        return self.events.get(name, [])

    def drive_globals(self):
        cfg = self.cfg
        values = [len(cfg.sessions), cfg.div_sel, cfg.se_pre, cfg.se_post, cfg.timeout,
                  cfg.stream, cfg.node_en, cfg.rx_en, cfg.tx_en, cfg.packet_m1, cfg.offset,
                  cfg.overrun]
        for name, value in zip(GLOBAL_INPUTS, values):
            getattr(self.dut, name).value = value

    def drive_session(self, select):
        sess = self.cfg.session(select)
        for name in SESSION_INPUTS:
            getattr(self.dut, f"rf_sess_{name}").value = getattr(sess, name)

    async def reset(self):
        dut = self.dut
        for name in ["rf_start", "rf_abort", "rst_ack", "mb_done", "rx_arrive", "tx_free_up"]:
            getattr(dut, name).value = 0
        self.drive_globals()
        self.drive_session(0)
        dut.clk.value = 0
        dut.rst_n.value = 1
        await Timer(CLOCK_NS, unit="ns")
        dut.rst_n.value = 0
        await Timer(CLOCK_NS, unit="ns")
        dut.u_seq.u_clock_hold.tb_clocks_on.value = 1
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def read(self, handle):
        return int(handle.value)

    async def run(self, limit=100000):
        """Start the run in cycle 2 and follow it until busy falls."""
        dut, seq, shift = self.dut, self.dut.u_seq, self.dut.u_shift_ctrl
        occ = self.dut.u_occ
        select = 0
        busy_seen = False
        for cycle in range(limit):
            # Inputs of this cycle
            dut.rf_start.value = int(cycle == 2)
            dut.rf_abort.value = int(self.abort_at is not None and self.abort_at(self, cycle))
            dut.rx_arrive.value = int(bool(self.supply(self, cycle)))
            dut.tx_free_up.value = int(bool(self.drain(self, cycle)))
            dut.mb_done.value = int(bool(self.mb_done(self, cycle)))
            dut.rst_ack.value = self.ack_level
            await RisingEdge(dut.clk)
            self.drive_session(select)
            await Timer(1, unit="ns")
            # Values set at edge `cycle + 1`, the edge that just passed
            edge = cycle + 1
            self.cycle = edge
            if self.read(seq.seq_run_start):
                self.note("start", edge)
            if self.read(seq.seq_sess_start):
                self.note("sess_start", edge)
                self.note("sess_mode", self.read(seq.seq_mode))
            if self.read(seq.seq_mb_start):
                self.note("mb_start", edge)
            clocks = self.read(dut.cut_clk)
            if clocks:
                self.note("pulse", edge)
                for domain in range(self.params.num_domains):
                    if (clocks >> domain) & 1:
                        self.note(f"pulse{domain}", edge)
            if not (self.read(occ.occ_enable_q) & 1) and not self.edges("gates_closed"):
                self.note("gates_closed", edge)
            for name in ["shift_topup_clear", "shift_topup_inject", "shift_slice",
                         "shift_slice_first", "shift_raw_slice", "shift_done", "shift_cut",
                         "shift_rx_take", "shift_tx_push", "shift_window_w0"]:
                if self.read(getattr(shift, name)):
                    # A strobe high after edge e acts at edge e + 1
                    self.note(name, edge + 1)
            if self.read(seq.seq_evt_cfg_error):
                self.note("cfg_error", edge)
                self.note("cfg_code", self.read(seq.seq_cfg_code))
                self.note("cfg_session", self.read(seq.seq_cfg_session))
            if self.read(seq.seq_res_ran):
                self.note("res_ran", self.read(seq.seq_session))
            if self.read(seq.seq_res_aborted):
                self.note("res_aborted", self.read(seq.seq_session))
            if self.read(seq.check_passed_q) and not self.edges("check_passed"):
                self.note("check_passed", edge)
            if self.read(seq.abort_pending_q) and not self.edges("abort_pending"):
                self.note("abort_pending", edge)
            for name in ["shift_load_wait", "shift_init_wait", "shift_raw_wait"]:
                if self.read(getattr(shift, name)):
                    self.note(name, edge)
            if self.read(seq.seq_evt_done):
                self.note("done", edge)
                self.note("abort_source", self.read(seq.seq_abort_source))
            se = self.read(dut.cut_se)
            if self.edges("se_level") and self.edges("se_level")[-1][1] != se:
                self.note("se_change", (edge, se))
            self.events["se_level"] = [(edge, se)]
            rst_req = self.read(seq.seq_rst_req)
            if rst_req != self.ack_level and self.ack_change is None:
                self.ack_change = edge + self.ack_delay
            if self.ack_change is not None and edge >= self.ack_change:
                self.ack_level = rst_req
                self.ack_change = None
            if self.read(dut.tb_rx_under) or self.read(dut.tb_tx_over):
                raise AssertionError(f"edge {edge}: a word was taken or pushed that was not there")
            if self.debug and self.debug[0] <= edge <= self.debug[1]:
                progress(f"edge {edge}: state {self.read(shift.shift_state_q)} gap "
                         f"{self.read(shift.shift_gap_q)} phase {self.read(shift.shift_phase_q)} "
                         f"init {self.read(shift.shift_init_count_q)} settled "
                         f"{self.read(shift.shift_init_settled_q)} clear "
                         f"{self.read(shift.shift_topup_clear)} inject "
                         f"{self.read(shift.shift_topup_inject)} slice {self.read(shift.shift_slice)}"
                         f" first {self.read(shift.shift_slice_first)} rx {self.read(dut.tb_rx_count)}")
            select = self.read(seq.seq_sess_sel)
            busy = self.read(seq.seq_busy)
            busy_seen = busy_seen or busy
            if busy_seen and not busy:
                return
        raise AssertionError(f"run did not end within {limit} cycles")


def measured_timeline(bench):
    """Edges of the run at the CUT: entry, and per session its lead-in, loads and last pulse."""
    pulses = bench.edges("pulse")
    entry = bench.edges("gates_closed")[0]
    shift_pulses = [edge for edge in pulses if edge > entry]
    sessions = []
    starts = bench.edges("sess_start") + bench.edges("mb_start")
    starts.sort()
    for index, start in enumerate(starts):
        following = starts[index + 1] if index + 1 < len(starts) else float("inf")
        own = [edge for edge in shift_pulses if start < edge < following]
        inits = [edge for edge in bench.edges("shift_topup_clear") if start < edge < following]
        sessions.append({"lead": start + 1, "pulses": own, "inits": inits})
    exit_stop = [edge for edge, level in bench.edges("se_change") if level == 0]
    return {"start": bench.edges("start")[0], "entry": entry, "sessions": sessions,
            "exit": exit_stop[-1] if exit_stop else None}


# Expected edges from the stream run timing table of the specification

def rerun_fast_forward(cfg, sess, params):
    target = cfg.session(sess.diag_session)
    first = sess.diag_interval * target.checkpoint if target.checkpoint else 0
    stepped = first % target.reseed if target.reseed else first
    return 25 + (24 if target.reseed else 0) + stepped * params.max_chain_len


def rerun_patterns(cfg, sess):
    target = cfg.session(sess.diag_session)
    if target.checkpoint == 0:
        return target.patterns
    first = sess.diag_interval * target.checkpoint
    return min(first + target.checkpoint, target.patterns) - first


def expected_timeline(cfg, params, start, memory_ends=(), entry=None):
    """Entry edge, per session the first INIT edge, shift pulse 0 and last shift pulse, and
    the exit stop edge. memory_ends gives, per memory session in order, the edge at which
    its cut_se rises, which the memory section of the specification times. A pin-mode run
    has no fixed entry edge, so its entry is given."""
    div, length = cfg.div, params.max_chain_len
    half = div // 2
    if entry is None:
        entry = start + ENTRY_UNIT * (params.num_sessions + 1)
    reference = entry
    memory_ends = list(memory_ends)
    sessions = []
    for index in range(len(cfg.sessions)):
        sess = cfg.applied(index)
        if sess.mode == 3:
            lead = reference + 7
            end_edge = memory_ends.pop(0)
            sessions.append({"lead": lead, "init": None, "first": None, "last": None})
            reference = end_edge + 1
            continue
        setup = 7 + (rerun_fast_forward(cfg, cfg.session(index), params) if sess.mode == 2 else 0)
        lead = reference + setup
        window = cfg.window(sess, params)
        extension = LEAD_PACKETS * cfg.packet_cycles if (sess.mode == 1 and cfg.stream) else 0
        first = lead + div + half + window + 1 + extension
        init = None
        if sess.mode == 1:
            init = lead + div + window - cfg.init_effective(sess, params) + extension
        if sess.mode == 2:
            unload = params.raw_periods * div
            period = length * div + window + unload
            last = first + (rerun_patterns(cfg, cfg.session(index)) - 1) * period + \
                length * div + window + (params.raw_periods - 1) * div
        else:
            last = first + sess.patterns * (length * div + window) + (length - 1) * div
        sessions.append({"lead": lead, "init": init, "first": first, "last": last})
        reference = last + div + 5
    return {"entry": entry, "sessions": sessions, "exit": reference + 1}


# Configuration check of the bench's fields, from the specification's tables

CAPTURE_SLOTS = 16
STREAM_MAX_INIT = 16


def intervals_of(sess):
    return 1 if sess.checkpoint == 0 else ceil_div(sess.patterns, sess.checkpoint)


def logic_code(sess, cfg, params):
    """Codes 6 to 12 of a BIST or top-up session; fill, X slices and goldens are fixed."""
    if sess.patterns == 0:
        return 6
    if sess.domains == 0 or sess.domains >> params.num_domains:
        return 7
    for domain in range(8):
        if (sess.domains >> domain) & 1:
            start = (sess.pulse_start >> (4 * domain)) & 0xF
            count = ((sess.pulse_count >> (2 * domain)) & 3) + 1
            if start + count > CAPTURE_SLOTS:
                return 8
    seeds = 1 if sess.reseed == 0 else ceil_div(sess.patterns, sess.reseed)
    if sess.mode == 0 and sess.seed_base + seeds > params.num_seeds:
        return 9
    if intervals_of(sess) > params.golden_depth:
        return 10
    if sess.mode == 1 and sess.init > 64:
        return 12
    return 0


def bandwidth_broken(cfg, sess, params):
    length, div, packet = params.max_chain_len, cfg.div, cfg.packet_cycles
    init = cfg.init_effective(sess, params)
    window = cfg.window(sess, params)
    return packet > div or packet * (length + init + 2) > length * div + window or \
        init > STREAM_MAX_INIT


def bandwidth_slack(cfg, sess, params):
    """Cycles to spare in a pattern period beyond the packets of its words and two more."""
    length, div, packet = params.max_chain_len, cfg.div, cfg.packet_cycles
    init = cfg.init_effective(sess, params)
    return length * div + cfg.window(sess, params) - packet * (length + init + 2)


def expected_check(cfg, params):
    """Configuration error code and session of a run, (0, 0) when it passes."""
    count = len(cfg.sessions)
    if count == 0 or count > params.num_sessions:
        return 1, 0
    if cfg.div_sel == 3:
        return 2, 0
    if cfg.se_pre == 0:
        return 3, 0
    if cfg.se_post == 0:
        return 4, 0
    if cfg.stream:
        if cfg.timeout == 0:
            return 19, 0
        if cfg.overrun:
            return 20, 0
        field = (params.num_channels + 1) * (cfg.rx_en + cfg.tx_en)
        if cfg.node_en and cfg.offset + field > cfg.packet_cycles * params.ssn_width:
            return 21, 0
    slow_rerun = False
    for index in range(count):
        sess = cfg.session(index)
        if sess.mode == 3:
            if sess.mem_mode == 3:
                return 5, index
            if sess.mem_set == 0 or sess.mem_set >> params.num_mems:
                return 16, index
            continue
        if sess.mode == 2:
            target = cfg.session(sess.diag_session) if sess.diag_session < params.num_sessions \
                else None
            if target is None or target.mode != 0:
                return 14, index
            code = logic_code(target, cfg, params)
            if code:
                return code, index
            if sess.diag_interval >= intervals_of(target):
                return 15, index
            if cfg.stream and not (cfg.node_en and cfg.tx_en):
                return 23, index
            slow_rerun = slow_rerun or cfg.packet_cycles > cfg.div
            continue
        code = logic_code(sess, cfg, params)
        if code:
            return code, index
        if sess.mode == 1 and cfg.stream:
            if not (cfg.node_en and cfg.rx_en):
                return 22, index
            if bandwidth_broken(cfg, sess, params) or slow_rerun:
                return 24, index
    return 0, 0
