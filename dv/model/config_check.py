# Configuration check at START

from dataclasses import dataclass

from . import timeline
from .build_params import domain_tables
from .regs import (DIV_VALUES, MEM_MODE_LOAD, MODE_BIST, MODE_MEMORY, MODE_RERUN, MODE_TOPUP,
                   Session, StreamConfig, as_globals, as_session)

OK = 0
SESSIONS_RANGE = 1
DIV_SELECT = 2
SE_PRE_ZERO = 3
SE_POST_ZERO = 4
MODE = 5
MEM_MODE = 5
PATTERNS_ZERO = 6
DOMAIN_SET = 7
PULSE_PROGRAM = 8
SEEDS = 9
GOLDENS = 10
FILL = 11
INIT = 12
XSLICE = 13
RERUN_TARGET = 14
RERUN_INTERVAL = 15
MEM_SET = 16
ALGORITHM = 17
BACKGROUNDS = 18
STREAM_TIMEOUT = 19
STREAM_OVERRUN = 20
STREAM_FIELD = 21
STREAM_RX_OFF = 22
STREAM_TX_OFF = 23
STREAM_BANDWIDTH = 24
SCOPE_DOMAIN = 25
SCOPE_MODE = 26
SCOPE_SET = 27
SCOPE_TEST_POINT = 28
THR_CRITICAL = 29
THR_STALE = 30
THR_TIMEOUT = 31

RUNNABLE_MODES = (MODE_BIST, MODE_TOPUP, MODE_RERUN, MODE_MEMORY)
MEM_ALGORITHMS = 3

MAX_SLOTS = 16
MAX_INIT = 64
CHECK_CYCLES_BASE = 8
CHECK_CYCLES_SESSION = 8
CHECK_CYCLES_RERUN = 32

# Bandwidth rule of a streamed top-up session
STREAM_SPARE_PACKETS = 2
STREAM_MAX_INIT = 16
STREAM_ENTRY_UNIT = 64


def ceil_div(a, b):
    return -(-a // b)


def seeds_used(session):
    return 1 if session.reseed == 0 else ceil_div(session.patterns, session.reseed)


def interval_count(session):
    return 1 if session.checkpoint == 0 else ceil_div(session.patterns, session.checkpoint)


def target_session(sessions, index):
    """Entry index of the session list, reset values where none is given."""
    return as_session(sessions[index]) if index < len(sessions) else Session()


def rerun_patterns(target, interval):
    """(p0, p1) of a re-run of one interval of a BIST session."""
    t = as_session(target)
    if t.checkpoint == 0:
        return 0, t.patterns
    first = interval * t.checkpoint
    return first, min(first + t.checkpoint, t.patterns)


def check_scope_session(session, params, domain):
    """Codes 26 to 28 of one session of a run of one domain, in their order."""
    s = as_session(session)
    if s.mode != MODE_BIST:
        return SCOPE_MODE
    if s.domains != 1 << domain:
        return SCOPE_SET
    tables = domain_tables(params)
    for kind, enables, count in (("TP_CTRL_DOMAIN", s.tp_ctrl, params["NUM_TP_CTRL"]),
                                 ("TP_OBS_DOMAIN", s.tp_obs, params["NUM_TP_OBS"])):
        if any((enables >> i) & 1 and tables[kind][i] != domain for i in range(count)):
            return SCOPE_TEST_POINT
    return OK


def check_session(session, params, modes=RUNNABLE_MODES, sessions=()):
    """First failing session code, or OK. modes lists the modes that the block runs, and
    sessions is the session list that a re-run session names its target in."""
    s = as_session(session)

    # Check mode
    if s.mode not in modes:
        return MODE
    if s.mode == MODE_MEMORY:
        return _check_memory(s, params)

    # Check a re-run on the fields of its target
    if s.mode == MODE_RERUN:
        if s.diag_session >= params["NUM_SESSIONS"]:
            return RERUN_TARGET
        target = target_session(sessions, s.diag_session)
        if target.mode != MODE_BIST:
            return RERUN_TARGET
        code = _check_fields(target, params)
        if code != OK:
            return code
        if s.diag_interval >= interval_count(target):
            return RERUN_INTERVAL
        return OK
    return _check_fields(s, params)


def _check_memory(s, params):
    # Check memory mode and set
    if s.mbist_mode == 3:
        return MEM_MODE
    if s.mem_set == 0 or s.mem_set >> params["NUM_MEMS"]:
        return MEM_SET

    # Check algorithm and backgrounds of a test
    if s.mbist_mode != MEM_MODE_LOAD:
        if s.algorithm >= MEM_ALGORITHMS:
            return ALGORITHM
        if s.backgrounds == 0:
            return BACKGROUNDS
    return OK


def _check_fields(s, params):
    # Check size
    if s.patterns == 0:
        return PATTERNS_ZERO

    # Check domains and pulse program
    if s.domains == 0 or s.domains >> params["NUM_DOMAINS"]:
        return DOMAIN_SET
    for d in s.domain_list():
        if s.pulse_start[d] + s.pulse_count[d] > MAX_SLOTS:
            return PULSE_PROGRAM

    # Check tables
    if s.mode == MODE_BIST and s.seed_base + seeds_used(s) > params["NUM_SEEDS"]:
        return SEEDS
    if s.golden_base + interval_count(s) > params["GOLDEN_DEPTH"]:
        return GOLDENS

    # Check fill, INIT and X slices
    if s.fill > 4:
        return FILL
    if s.mode == MODE_TOPUP and s.init > MAX_INIT:
        return INIT
    if s.dynamic_masking and any(index >= params["MAX_CHAIN_LEN"] for index in s.valid_xslices()):
        return XSLICE
    return OK


def field_bits(stream, params):
    """Bits of the node's field: the enabled in and out parts."""
    part = params["NUM_CHANNELS"] + 1
    return part * (int(bool(stream.receive)) + int(bool(stream.transmit)))


def field_fits(stream, params):
    return stream.offset + field_bits(stream, params) \
        <= stream.packet_cycles * params.get("SSN_WIDTH", 8)


def bandwidth_ok(run, session, stream, params):
    """The bus keeps up with a streamed top-up session."""
    g, s = as_globals(run), as_session(session)
    div = DIV_VALUES[g.div_sel]
    length = params["MAX_CHAIN_LEN"]
    init = timeline.init_eff(s.init, params["PRPG_WIDTH"], params["NUM_CHANNELS"], div)
    window = timeline.window_length(g.se_pre, g.se_post, timeline.slot_count(s), div, True, init)
    packets = stream.packet_cycles
    return (packets <= div
            and packets * (length + init + STREAM_SPARE_PACKETS) <= length * div + window
            and init <= STREAM_MAX_INIT)


def check_stream_globals(run, stream, params):
    g = as_globals(run)
    if g.timeout == 0:
        return STREAM_TIMEOUT
    if stream.overrun:
        return STREAM_OVERRUN
    if stream.node_enable and not field_fits(stream, params):
        return STREAM_FIELD
    return OK


def check_stream_session(run, sessions, index, stream, params):
    """Codes 22 to 24 of one session of a stream run, after its other codes passed."""
    g = as_globals(run)
    s = as_session(sessions[index])
    if s.mode == MODE_RERUN and not (stream.node_enable and stream.transmit):
        return STREAM_TX_OFF
    if s.mode != MODE_TOPUP:
        return OK
    if not (stream.node_enable and stream.receive):
        return STREAM_RX_OFF
    slow_rerun = any(as_session(sessions[earlier]).mode == MODE_RERUN
                     and stream.packet_cycles > DIV_VALUES[g.div_sel] for earlier in range(index))
    if slow_rerun or not bandwidth_ok(g, s, stream, params):
        return STREAM_BANDWIDTH
    return OK


@dataclass
class ThrottleAtStart:
    """What the throttle shows to the check: the enable, the critical flag and the stale
    state."""

    enable: bool = False
    critical: bool = False
    stale: bool = True


def throttle_applies(run, sessions, enable):
    """Throttling paces the run: it is on at START and no session of the run is a top-up
    or a re-run session."""
    g = as_globals(run)
    modes = [as_session(s).mode for s in sessions[:g.sessions]]
    return bool(enable) and not any(mode in (MODE_TOPUP, MODE_RERUN) for mode in modes)


def check_throttle_run(run, sessions, throttle):
    """Code 31, checked after every session."""
    g = as_globals(run)
    bist = any(as_session(s).mode == MODE_BIST for s in sessions[:g.sessions])
    if throttle_applies(g, sessions, throttle.enable) and bist and g.timeout == 0:
        return THR_TIMEOUT
    return OK


def check(run, sessions, params, modes=RUNNABLE_MODES, stream=None, throttle=None):
    """Return (code, session) as ERROR_INFO reports it, (0, 0) when the run may start.
    stream is the StreamConfig of the block, None for pin mode. throttle is the
    ThrottleAtStart of the run, None for throttling off."""
    g = as_globals(run)
    stream = stream if stream is not None and stream.source else None
    throttle = throttle if throttle is not None and throttle.enable else None

    # Check global fields
    if g.sessions == 0 or g.sessions > params["NUM_SESSIONS"]:
        return SESSIONS_RANGE, 0
    if g.div_sel == 3:
        return DIV_SELECT, 0
    if g.se_pre == 0:
        return SE_PRE_ZERO, 0
    if g.se_post == 0:
        return SE_POST_ZERO, 0
    if g.one_domain and g.domain >= params["NUM_DOMAINS"]:
        return SCOPE_DOMAIN, 0
    if stream is not None:
        code = check_stream_globals(g, stream, params)
        if code != OK:
            return code, 0
    if throttle is not None and throttle.critical:
        return THR_CRITICAL, 0
    if throttle is not None and throttle.stale:
        return THR_STALE, 0

    # Check every session of the run in order
    if len(sessions) < g.sessions:
        raise ValueError(f"the run names {g.sessions} sessions, {len(sessions)} given")
    for index in range(g.sessions):
        code = OK
        if g.one_domain:
            code = check_scope_session(sessions[index], params, g.domain)
        if code == OK:
            code = check_session(sessions[index], params, modes, sessions)
        if code == OK and stream is not None:
            code = check_stream_session(g, sessions, index, stream, params)
        if code != OK:
            return code, index
    if throttle is not None and check_throttle_run(g, sessions, throttle) != OK:
        return THR_TIMEOUT, g.sessions - 1
    return OK, 0


def check_cycles(run, sessions):
    """Most cycles that the check of a run may take, in either scope."""
    g = as_globals(run)
    # A run of no sessions still reads session 0 before it gives code 1
    counted = max(g.sessions, 1)
    reruns = sum(1 for s in sessions[:counted] if as_session(s).mode == MODE_RERUN)
    return CHECK_CYCLES_BASE + CHECK_CYCLES_SESSION * counted + CHECK_CYCLES_RERUN * reruns


def stream_check_cycles(params):
    """Most cycles that the check of a stream run may take: it ends before test entry."""
    return STREAM_ENTRY_UNIT * (params["NUM_SESSIONS"] + 1)
