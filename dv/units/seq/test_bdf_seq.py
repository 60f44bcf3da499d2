"""Sequencer unit tests"""

from dataclasses import replace

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dv.common.runner import REPO_ROOT, run_cocotb
from seq_bench import (
    ABORT_KEY,
    ABORT_TAP_RESET,
    ABORT_TIMEOUT,
    HANDSHAKE_LIMIT,
    SYNC_EDGES,
    TIMEOUT_UNIT,
    TP_CTRL_OFFSET,
    TP_OBS_OFFSET,
    RunConfig,
    SeqBench,
    Session,
    ceil_div,
    cycles_where,
    check_check_phase,
    check_chip_domains,
    check_end_events,
    check_full_run,
    check_scope_run,
    domain_points,
    expected_check,
    first_where,
    make_rng,
    progress,
    random_config,
    tp_domain_parameter,
)

SEED = 20240611
RANDOM_CHECKS = 120
RANDOM_RUNS = 24

STATE_EXIT_REQ = 7
STATE_EXIT_WAIT = 9
STICKY_EDGES = 1


# Configurations

def base_session(params, index=0, patterns=None):
    """A valid BIST session that fits the build."""
    patterns = patterns if patterns is not None else 4 + index
    reseed = 2 if params.num_seeds >= ceil_div(patterns, 2) else 0
    seeds_used = ceil_div(patterns, reseed) if reseed else 1
    checkpoint = 3 if params.golden_depth >= ceil_div(patterns, 3) else 0
    intervals = ceil_div(patterns, checkpoint) if checkpoint else 1
    domains = (1 << params.num_domains) - 1
    return Session(
        domains=domains,
        patterns=patterns,
        reseed=reseed,
        checkpoint=checkpoint,
        seed_base=min(index, params.num_seeds - seeds_used),
        golden_base=min(2 * index, params.golden_depth - intervals),
        pulse_count=0x9 ^ (index << 2),
        pulse_start=0x0302 + index,
        fill=index % 5,
        mask_seed=0x0123_4567_89AB_CDEF + index,
        xslice=0x8000 | (params.max_chain_len - 1),
        dyn_mask=1,
    )


def base_config(params, sessions=None, **overrides):
    count = min(3, params.num_sessions) if sessions is None else sessions
    cfg = RunConfig(
        sessions=[base_session(params, index) for index in range(params.num_sessions)],
        run_sessions=count,
        div_sel=0,
        se_pre=1,
        se_post=1,
    )
    return replace(cfg, **overrides)


def with_session(cfg, index, **fields):
    sessions = list(cfg.sessions)
    sessions[index] = replace(sessions[index], **fields)
    return replace(cfg, sessions=sessions)


def seeds_past(params):
    """Session fields whose seeds run past the table."""
    if params.num_seeds < 64:
        return dict(seed_base=params.num_seeds, reseed=0)
    # The base field cannot name a seed past 63, so use two seeds from the last one
    return dict(seed_base=63, reseed=1, patterns=2)


def goldens_past(params):
    """Session fields whose intervals run past the golden table."""
    if params.golden_depth < 1024:
        return dict(golden_base=params.golden_depth, checkpoint=0)
    return dict(golden_base=1023, checkpoint=1, patterns=2, reseed=0)


def config_error_cases(params):
    """Directed cases as (name, config, code that the case is built to give)."""
    base = base_config(params, sessions=1)
    seeds_over = seeds_past(params)
    goldens_over = goldens_past(params)
    cases = [
        ("no sessions", replace(base, run_sessions=0), 1),
        ("global order 1", replace(base, run_sessions=0, div_sel=3, se_pre=0), 1),
        ("div select 3", replace(base, div_sel=3), 2),
        ("global order 2", replace(base, div_sel=3, se_pre=0, se_post=0), 2),
        ("se_pre zero", replace(base, se_pre=0), 3),
        ("global order 3", replace(base, se_pre=0, se_post=0), 3),
        ("se_post zero", replace(base, se_post=0), 4),
        ("global before session", with_session(replace(base, se_post=0), 0, mode=3), 4),
        ("memory mode 3", with_session(base, 0, mode=3, mem_mode=3, mem_set=1,
                                       mem_backgrounds=1), 5),
        ("memory mode before set", with_session(base, 0, mode=3, mem_mode=3), 5),
        ("empty memory set", with_session(base, 0, mode=3, mem_backgrounds=1), 16),
        ("set before algorithm", with_session(base, 0, mode=3, mem_algorithm=3), 16),
        ("algorithm 3", with_session(base, 0, mode=3, mem_set=1, mem_algorithm=3,
                                     mem_backgrounds=1), 17),
        ("algorithm before backgrounds", with_session(base, 0, mode=3, mem_mode=1, mem_set=1,
                                                      mem_algorithm=15), 17),
        ("no background", with_session(base, 0, mode=3, mem_mode=1, mem_set=1,
                                       mem_algorithm=2), 18),
        ("top-up accepted", with_session(base, 0, mode=1), 0),
        ("re-run of itself", with_session(base, 0, mode=2, diag_session=0), 14),
        ("top-up init past 64", with_session(base, 0, mode=1, init=100), 12),
        ("top-up init of 64", with_session(base, 0, mode=1, init=64), 0),
        ("top-up ignores the seed table", with_session(base, 0, mode=1, **seeds_over), 0),
        ("init before X slice", with_session(base, 0, mode=1, init=65, dyn_mask=1,
                                             xslice=0x8000 | params.max_chain_len), 12),
        ("memory mode before patterns", with_session(base, 0, mode=3, mem_mode=3, patterns=0), 5),
        ("no patterns", with_session(base, 0, patterns=0), 6),
        ("patterns before domains", with_session(base, 0, patterns=0, domains=0), 6),
        ("empty domain set", with_session(base, 0, domains=0), 7),
        ("domains before pulses", with_session(base, 0, domains=0, pulse_start=0xF), 7),
        ("pulse past slot 15", with_session(base, 0, domains=1, pulse_start=0xF, pulse_count=1), 8),
        ("pulses before seeds", with_session(base, 0, pulse_start=0xE, pulse_count=0x2,
                                             **seeds_over), 8),
        ("seed base past table", with_session(base, 0, **seeds_over), 9),
        ("seeds before goldens", with_session(base, 0, **dict(goldens_over, **seeds_over)), 9),
        ("golden base past table", with_session(base, 0, **goldens_over), 10),
        ("goldens before fill", with_session(base, 0, fill=5, **goldens_over), 10),
        ("fill 5", with_session(base, 0, fill=5), 11),
        ("fill 7", with_session(base, 0, fill=7), 11),
        ("fill before X slice", with_session(base, 0, fill=6, dyn_mask=1,
                                             xslice=0x8000 | params.max_chain_len), 11),
        ("X slice past chain", with_session(base, 0, dyn_mask=1,
                                            xslice=(0x8000 | params.max_chain_len) << 112), 13),
        # Passing boundaries
        ("pulse ends on slot 16", with_session(base, 0, domains=1, pulse_start=0xC,
                                               pulse_count=0x3), 0),
        ("last seed used", with_session(base, 0, seed_base=params.num_seeds - 1, reseed=0), 0),
        ("last golden used",
         with_session(base, 0, golden_base=params.golden_depth - 1, checkpoint=0), 0),
        ("X slice entry not valid", with_session(base, 0, dyn_mask=1, xslice=0x1FFF)),
        ("X slice without masking", with_session(base, 0, dyn_mask=0, xslice=0x9FFF)),
    ]
    if params.num_sessions < 15:
        cases.append(("too many sessions", replace(base, run_sessions=params.num_sessions + 1), 1))
    if params.num_mems < 16:
        cases.append(("memory past the build",
                      with_session(base, 0, mode=3, mem_set=1 << params.num_mems,
                                   mem_backgrounds=1), 16))
    if params.num_domains < 8:
        cases.append(("domain past the build",
                      with_session(base, 0, domains=1 << params.num_domains), 7))
    if params.num_seeds >= 3:
        # Five patterns reseeded every two use three seeds
        cases.append(("seeds run out", with_session(base, 0, patterns=5, reseed=2,
                                                    seed_base=params.num_seeds - 2), 9))
        cases.append(("seeds fit exactly", with_session(base, 0, patterns=5, reseed=2,
                                                        seed_base=params.num_seeds - 3), 0))
    if params.golden_depth >= 3:
        cases.append(("goldens run out", with_session(base, 0, patterns=7, checkpoint=3, reseed=0,
                                                      golden_base=params.golden_depth - 2), 10))
        cases.append(("goldens fit exactly", with_session(base, 0, patterns=7, checkpoint=3, reseed=0,
                                                          golden_base=params.golden_depth - 3), 0))
    if params.num_sessions < 8:
        cases.append(("re-run target past the build",
                      with_session(base, 0, mode=2, diag_session=params.num_sessions), 14))
    if params.num_sessions >= 2:
        pair = base_config(params, sessions=2)
        target = pair.sessions[0]
        intervals = ceil_div(target.patterns, target.checkpoint) if target.checkpoint else 1
        # A later failing session shows that the memory session passed its own check
        cases.append(("memory session ignores logic fields",
                      with_session(with_session(pair, 0, mode=3, mem_mode=1, mem_set=1,
                                                mem_backgrounds=1, patterns=0, domains=0, fill=7),
                                   1, patterns=0), 6))
        cases.append(("repair load ignores algorithm and backgrounds",
                      with_session(with_session(pair, 0, mode=3, mem_mode=2, mem_set=1,
                                                mem_algorithm=9), 1, patterns=0), 6))
        cases.append(("re-run of a memory session",
                      with_session(with_session(pair, 0, mode=3, mem_set=1, mem_backgrounds=1),
                                   1, mode=2, diag_session=0), 14))
        cases.append(("re-run of a top-up session",
                      with_session(with_session(pair, 0, mode=1), 1, mode=2, diag_session=0), 14))
        cases.append(("re-run interval past the target",
                      with_session(pair, 1, mode=2, diag_session=0, diag_interval=intervals), 15))
        cases.append(("re-run checks the target fields",
                      with_session(with_session(replace(pair, run_sessions=1), 1, fill=5), 0,
                                   mode=2, diag_session=1), 11))
        cases.append(("re-run target outside the run",
                      with_session(replace(pair, run_sessions=1), 0, mode=2, diag_session=1,
                                   diag_interval=0xFFFF), 15))
        cases.append(("re-run ignores its own fields",
                      with_session(replace(pair, run_sessions=1), 0, mode=2, diag_session=1,
                                   patterns=0, domains=0, fill=7), 0))
        cases.append(("re-run reports its target's code",
                      with_session(with_session(replace(pair, run_sessions=1), 1, patterns=0), 0,
                                   mode=2, diag_session=1), 6))
    if params.num_sessions >= 3:
        multi = base_config(params, sessions=3)
        cases.append(("error in session 2", with_session(multi, 2, patterns=0), 6))
        cases.append(("first failing session", with_session(with_session(multi, 1, fill=6), 2,
                                                            mode=3), 11))
        cases.append(("session past the run ignored",
                      with_session(replace(multi, run_sessions=2), 2, mode=3), 0))
    return [(name, cfg, code[0] if code else 0) for name, cfg, *code in cases]


async def new_bench(dut, cfg, **options):
    bench = SeqBench(dut, cfg, **options)
    await bench.reset()
    return bench


async def run_once(bench, cfg, expect=None, *, tap=False, limit=200000):
    """Start one run with cfg and check it against the specification."""
    bench.cfg = cfg
    await bench.run(cycles=2)
    start = await bench.start_run(tap=tap)
    await bench.run_to_idle(start, limit=limit)
    code, session = expected_check(cfg, bench.params)
    expect = dict(expect or {})
    if expect.get("kind") == "check_abort":
        check_check_phase(bench, start, expect)
    elif code:
        check_check_phase(bench, start, {"kind": "cfg_error", "code": code, "session": session})
    elif cfg.scope:
        end = check_scope_run(bench, start, expect)
        check_end_events(bench.trace, end, 0)
    else:
        check_full_run(bench, start, expect)
    return start


# Abort triggers

def abort_at(bench, cycle, *, source=ABORT_KEY, record=None, length=4):
    """Drive the abort request of `source` so that the sequencer sees it in `cycle`."""
    if source == ABORT_KEY:
        bench.pulse(cycle, "rf_abort", length=1)
        if record is not None:
            record["request"] = cycle
    elif source == ABORT_TAP_RESET:
        # Two synchronizer flops lie between the level and the sequencer
        bench.pulse(cycle - 2, "tap_reset_level", length=length)
        if record is not None:
            record["request"] = cycle


def when(predicate, action):
    """Watcher that runs action(bench, cycle) once predicate(bench, cycle, sample) holds."""
    def watcher(bench, cycle, sample):
        if predicate(bench, cycle, sample):
            action(bench, cycle)
            return True
        return False
    return watcher


def on_load(session_index, load_index):
    seen = {"sessions": -1, "loads": -1}

    def predicate(bench, cycle, sample):
        if sample["sess_start"]:
            seen["sessions"] += 1
            seen["loads"] = -1
        if sample["shift_load_start"]:
            seen["loads"] += 1
            return seen["sessions"] == session_index and seen["loads"] == load_index
        return False
    return predicate


def on_count(name, occurrence):
    seen = {"count": 0}

    def predicate(bench, cycle, sample):
        if sample[name]:
            seen["count"] += 1
            return seen["count"] == occurrence
        return False
    return predicate


def schedule_abort(bench, kind, record, *, session=0, load=0, offset=0, source=ABORT_KEY):
    """Arm an abort of the given phase; record gets the request cycle."""
    # Leave room for the synchronizer in front of a TAP reset
    if source == ABORT_TAP_RESET:
        offset += 2
    if kind == "check":
        def action(b, cycle):
            abort_at(b, cycle + 2 + offset, source=source, record=record)
        bench.watch(when(lambda b, c, s: s["rf_start"], action))
    elif kind == "enter":
        bench.watch(when(lambda b, c, s: s["res_clear"],
                         lambda b, c: abort_at(b, c + 1 + offset, source=source, record=record)))
    elif kind == "lead":
        bench.watch(when(on_count("sess_start", session + 1),
                         lambda b, c: abort_at(b, c + 2 + offset, source=source, record=record)))
    elif kind == "load":
        bench.watch(when(on_load(session, load),
                         lambda b, c: abort_at(b, c + 2 + offset, source=source, record=record)))
    elif kind == "window":
        def action(b, cycle):
            w0 = b.shift.active["loads"][-1]["w0"]
            abort_at(b, w0 + offset, source=source, record=record)
        bench.watch(when(on_load(session, load), action))
    elif kind == "fast_forward":
        bench.watch(when(on_count("ff_load", 1),
                         lambda b, c: abort_at(b, c + 1 + offset, source=source, record=record)))
    elif kind == "between":
        bench.watch(when(on_count("shift_done", session + 1),
                         lambda b, c: abort_at(b, c + 1 + offset, source=source, record=record)))
    elif kind == "exit":
        bench.watch(when(lambda b, c, s: s["rst_req"],
                         lambda b, c: abort_at(b, c + 1 + offset, source=source, record=record)))
    elif kind == "stop":
        bench.watch(when(on_count("shift_done", session + 1),
                         lambda b, c: abort_at(b, c + 1, source=source, record=record)))
    else:
        raise ValueError(kind)


def abort_expectation(kind, record, cfg, *, session=0, filler=False, source=ABORT_KEY):
    abort = {"request": record["request"], "source": source, "effective": True}
    if kind == "check":
        return {"kind": "check_abort", "request": record["request"], "source": source}
    if kind == "enter":
        return {"abort": abort, "sessions_started": 0, "sessions_ran": 0, "session_aborted": 0}
    if kind == "fast_forward":
        return {"abort": abort, "sessions_started": session, "sessions_ran": session,
                "session_aborted": session}
    if kind == "between":
        return {"abort": abort, "sessions_started": session + 1, "sessions_ran": session + 1,
                "session_aborted": session + 1}
    if kind in ("load", "window") and filler:
        # An abort that takes effect after the filler load leaves the session run to its end
        return {"abort": abort, "sessions_started": session + 1, "sessions_ran": session + 1,
                "stop_from_pending": True}
    if kind in ("lead", "load", "window"):
        return {"abort": abort, "sessions_started": session + 1, "sessions_ran": session,
                "session_aborted": session, "stop_from_pending": True}
    if kind in ("exit", "stop"):
        return {"abort": dict(abort, effective=False)}
    raise ValueError(kind)


async def run_with_abort(bench, cfg, kind, *, tap=False, source=ABORT_KEY, **where):
    record = {}
    bench.cfg = cfg
    schedule_abort(bench, kind, record, source=source, **where)
    await bench.run(cycles=2)
    start = await bench.start_run(tap=tap)
    await bench.run_to_idle(start)
    assert "request" in record, f"abort trigger '{kind}' never fired"
    # An abort late in the last window may miss its decision point and let the filler run
    session = where.get("session", 0)
    records = bench.shift.sessions[bench.shift.run_first:]
    filler = session < len(records) and (records[session]["complete"] or (
        cfg.session(session).mode != 2 and
        len(records[session]["loads"]) == cfg.session(session).patterns + 1))
    expect = abort_expectation(kind, record, cfg, session=session, filler=filler, source=source)
    if expect.get("kind") == "check_abort":
        check_check_phase(bench, start, expect)
    elif cfg.scope:
        end = check_scope_run(bench, start, expect)
        effective = expect["abort"]["effective"]
        check_end_events(bench.trace, end, source if effective else 0)
    else:
        check_full_run(bench, start, expect)
    return start


# Runs of one domain

def scope_session(params, domain, index=0, patterns=None):
    """A valid BIST session of domain D, with every test point of D enabled."""
    sess = base_session(params, index, patterns)
    return replace(
        sess,
        domains=1 << domain,
        tp_ctrl=domain_points(params.num_tp_ctrl, params.tp_ctrl_domain, domain),
        tp_obs=domain_points(params.num_tp_obs, params.tp_obs_domain, domain),
    )


def scope_config(params, domain, sessions=None, **overrides):
    cfg = base_config(params, sessions=sessions, scope=1, domain=domain, **overrides)
    cfg.sessions = [scope_session(params, domain, index) for index in range(params.num_sessions)]
    return cfg


def other_point(count, domain_of, domain):
    """Highest point outside domain D, or None."""
    points = [point for point in range(count) if domain_of(point) != domain]
    return points[-1] if points else None


def scope_error_cases(params):
    """Directed refusals of runs of one domain, as (name, config, code)."""
    domains = params.num_domains
    last = domains - 1
    base = scope_config(params, last, sessions=1)
    cases = [
        ("D of the last domain", base, 0),
        ("whole chip ignores D", replace(base_config(params, sessions=1), domain=7), 0),
        ("top-up in a run of D", with_session(base, 0, mode=1), 26),
        ("re-run in a run of D", with_session(base, 0, mode=2, diag_session=0), 26),
        ("memory session in a run of D", with_session(base, 0, mode=3, mem_set=1,
                                                      mem_backgrounds=1), 26),
        ("mode before patterns", with_session(base, 0, mode=1, patterns=0), 26),
        ("mode before domain set", with_session(base, 0, mode=1, domains=0), 26),
        ("empty domain set", with_session(base, 0, domains=0), 27),
        ("every domain", with_session(base, 0, domains=0xFF), 27),
        ("domain set before patterns", with_session(base, 0, domains=0, patterns=0), 27),
        ("D's checks before fill", with_session(base, 0, fill=5, domains=0), 27),
        ("patterns after the scope checks", with_session(base, 0, patterns=0), 6),
        ("se_post before D", replace(base, se_post=0, domain=7), 4),
        ("session count before D", replace(base, run_sessions=0, domain=7), 1),
    ]
    if domains < 8:
        cases.append(("D past the build", replace(base, domain=domains), 25))
        cases.append(("D of 7", replace(base, domain=7), 25))
        cases.append(("D before session codes", with_session(replace(base, domain=domains), 0,
                                                            mode=1, patterns=0), 25))
        cases.append(("set with a bit past the build",
                      with_session(base, 0, domains=(1 << last) | (1 << domains)), 27))
    if domains > 1:
        other = scope_config(params, 0, sessions=1)
        cases.append(("D of domain 0", other, 0))
        cases.append(("set of another domain", with_session(base, 0, domains=1), 27))
        cases.append(("set of D and another", with_session(base, 0, domains=(1 << last) | 1), 27))
        ctrl = other_point(params.num_tp_ctrl, params.tp_ctrl_domain, last)
        obs = other_point(params.num_tp_obs, params.tp_obs_domain, last)
        own = base.sessions[0]
        cases.append(("control point of another domain",
                      with_session(base, 0, tp_ctrl=own.tp_ctrl | (1 << ctrl)), 28))
        cases.append(("observe point of another domain",
                      with_session(base, 0, tp_obs=own.tp_obs | (1 << obs)), 28))
        cases.append(("only another domain's point",
                      with_session(base, 0, tp_ctrl=1 << ctrl, tp_obs=0), 28))
        cases.append(("test points before patterns",
                      with_session(base, 0, tp_obs=1 << obs, patterns=0), 28))
        cases.append(("domain set before test points",
                      with_session(base, 0, tp_obs=1 << obs, domains=0), 27))
        cases.append(("no test points", with_session(base, 0, tp_ctrl=0, tp_obs=0), 0))
        cases.append(("whole chip ignores test point domains",
                      with_session(base_config(params, sessions=1), 0, tp_ctrl=1 << ctrl,
                                   tp_obs=1 << obs), 0))
        if params.num_sessions >= 2:
            pair = scope_config(params, last, sessions=2)
            cases.append(("test point in session 1",
                          with_session(pair, 1, tp_ctrl=pair.sessions[1].tp_ctrl | (1 << ctrl)),
                          28))
            cases.append(("mode in session 1", with_session(pair, 1, mode=1), 26))
    return cases


async def withheld_ack_retry(bench, cfg):
    """Withhold rst_ack, send ABORT keys around the handshake timeout and answer the retry.

    Returns the start cycle, the first request, the cycle of the key taken as a retry and
    the release edge.
    """
    trace = bench.trace
    bench.cfg = cfg
    bench.ack_rise, bench.ack_fall = None, 2
    start = await bench.start_run()
    await bench.run(until=lambda b: b.trace[-1]["rst_req"], limit=20000)
    request = len(trace) - 1
    timeout = request + HANDSHAKE_LIMIT

    # Keys before STICKY shows the timeout are ignored
    bench.pulse(request + 8, "rf_abort")
    bench.pulse(timeout, "rf_abort")
    key = timeout + STICKY_EDGES
    bench.pulse(key, "rf_abort")
    await bench.run(cycles=key + 3 - bench.cycle)
    assert cycles_where(trace, "evt_hs_timeout", request) == [timeout], \
        f"handshake timeouts {cycles_where(trace, 'evt_hs_timeout', request)}, expected {timeout}"
    assert all(trace[c]["rst_req"] and trace[c]["state"] == STATE_EXIT_REQ
               for c in range(request, key + 1)), "an ABORT key before the timeout acted"

    # rst_req falls one edge after the key and rises again, rst_ack being low throughout
    assert not trace[key + 1]["rst_req"], f"rst_req not dropped at {key + 1}"
    assert trace[key + 2]["rst_req"], f"rst_req not raised again at {key + 2}"
    assert all(trace[c]["busy"] and trace[c]["domain_test"] and not trace[c]["gates_open"]
               for c in range(key, key + 3)), "the retry left test state"
    assert {trace[c]["rst_domains"] for c in range(request, key + 3)} == \
        {trace[request]["rst_domains"]}, "rst_domains changed in the retry"

    # The timeout restarts with the new request, so a late answer raises it again
    answer = key + 2 + HANDSHAKE_LIMIT + 10
    bench.schedule_ack(answer, 1)
    await bench.run_to_idle(start)
    assert cycles_where(trace, "evt_hs_timeout", key + 1, answer) == [key + 2 + HANDSHAKE_LIMIT], \
        "the handshake timeout did not restart with the retry"
    release = answer + SYNC_EDGES + 1
    bench.ack_rise, bench.ack_fall = 1, 1
    return start, request, key, release


# Tests

@cocotb.test()
async def config_errors_directed(dut):
    bench = await new_bench(dut, RunConfig())
    cases = config_error_cases(bench.params)
    for number, (name, cfg, code) in enumerate(cases):
        expected, session = expected_check(cfg, bench.params)
        assert expected == code, f"case '{name}' builds code {expected}, meant {code}"
        progress(f"check case {number + 1}/{len(cases)} '{name}': code {code} session {session}")
        await run_once(bench, cfg)
    codes = {code for _, _, code in cases}
    progress(f"codes seen: {sorted(codes)}")


@cocotb.test()
async def config_errors_random(dut):
    bench = await new_bench(dut, RunConfig())
    rng = make_rng(SEED)
    counts = {}
    for number in range(RANDOM_CHECKS):
        cfg = random_config(rng, bench.params, valid=False)
        # Keep passing runs short
        for index, sess in enumerate(cfg.sessions):
            cfg.sessions[index] = replace(sess, patterns=min(sess.patterns, 3))
        code, session = expected_check(cfg, bench.params)
        counts[code] = counts.get(code, 0) + 1
        if number % 20 == 0:
            progress(f"random check {number}/{RANDOM_CHECKS}: code {code} session {session}")
        await run_once(bench, cfg)
    progress(f"random checks by code: {dict(sorted(counts.items()))}")


@cocotb.test()
async def multi_session_order(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    for div_sel in range(3):
        cfg = base_config(params, sessions=params.num_sessions, div_sel=div_sel,
                          se_pre=2 + div_sel, se_post=1 + 3 * div_sel)
        progress(f"{params.num_sessions} sessions at DIV select {div_sel}")
        await run_once(bench, cfg)

    # Reseed and checkpoint corner cases in one session each
    corners = [
        dict(patterns=1, reseed=0, checkpoint=0),
        dict(patterns=1, reseed=1, checkpoint=1),
        dict(patterns=6, reseed=3, checkpoint=2),
        dict(patterns=7, reseed=7, checkpoint=7),
        dict(patterns=7, reseed=1, checkpoint=8),
        dict(patterns=9, reseed=4, checkpoint=4),
    ]
    for fields in corners:
        seeds = ceil_div(fields["patterns"], fields["reseed"]) if fields["reseed"] else 1
        intervals = ceil_div(fields["patterns"], fields["checkpoint"]) \
            if fields["checkpoint"] else 1
        if seeds > params.num_seeds or intervals > params.golden_depth:
            fields = dict(fields, reseed=0, checkpoint=0)
        cfg = with_session(base_config(params, sessions=1), 0, seed_base=0, golden_base=0,
                           **fields)
        progress(f"corner {fields}")
        await run_once(bench, cfg)


@cocotb.test()
async def abort_phases(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    sessions = min(3, params.num_sessions)
    cfg = base_config(params, sessions=sessions)
    last = sessions - 1
    phases = [
        ("check", {}),
        ("enter", {"offset": 0}),
        ("enter", {"offset": 1}),
        ("lead", {"session": 0}),
        ("load", {"session": 0, "load": 0, "offset": 1}),
        ("load", {"session": last, "load": 2, "offset": 3}),
        ("window", {"session": 0, "load": 1, "offset": 0}),
        ("window", {"session": last, "load": 3, "offset": 2}),
        ("load", {"session": last, "load": cfg.sessions[last].patterns, "offset": 2}),
        ("window", {"session": last, "load": cfg.sessions[last].patterns, "offset": 1}),
        ("exit", {"offset": 0}),
        ("exit", {"offset": 3}),
        ("stop", {"session": last}),
    ]
    if sessions > 1:
        phases += [("between", {"session": 0, "offset": 0}),
                 ("between", {"session": sessions - 2, "offset": 3})]
    for kind, where in phases:
        progress(f"abort during {kind} {where}")
        await run_with_abort(bench, cfg, kind, **where)

    # An ABORT key while idle changes nothing
    bench.cfg = cfg
    first = bench.cycle
    bench.pulse(first + 1, "rf_abort")
    await bench.run(cycles=8)
    assert not any(s["busy"] or s["evt_done"] or s["evt_aborted"] for s in bench.trace[first:]), \
        "ABORT while idle had an effect"


@cocotb.test()
async def rerun_sessions(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    if params.num_sessions < 2:
        progress("a re-run needs a second session as its target, skipped on this build")
        return
    seeds = params.num_seeds
    target = replace(base_session(params, 0, patterns=7), reseed=2 if seeds >= 4 else 0,
                     checkpoint=3 if params.golden_depth >= 3 else 0, seed_base=0, golden_base=0,
                     fill=3)
    intervals = ceil_div(target.patterns, target.checkpoint) if target.checkpoint else 1
    count = min(params.num_sessions, 4)

    # Re-runs after their target, of every interval, at each DIV
    for div_sel in range(3):
        sessions = [target] + [Session(mode=2, diag_session=0, diag_interval=(i + div_sel) %
                                       intervals, domains=0, patterns=0, fill=7)
                               for i in range(count - 1)]
        cfg = replace(base_config(params, sessions=count, div_sel=div_sel), sessions=sessions +
                      base_config(params).sessions[count:])
        progress(f"target and {count - 1} re-runs at DIV select {div_sel}")
        await run_once(bench, cfg)

    # A re-run as session 0 of a target outside the run, without reseeding or checkpoints
    for fields in (dict(reseed=0, checkpoint=2), dict(reseed=1, checkpoint=0)):
        outside = replace(target, **fields)
        spans = ceil_div(outside.patterns, outside.checkpoint) if outside.checkpoint else 1
        sessions = [Session(mode=2, diag_session=1, diag_interval=spans - 1), outside]
        cfg = replace(base_config(params, sessions=1), sessions=sessions +
                      base_config(params).sessions[2:])
        progress(f"re-run of a target outside the run, {fields}")
        await run_once(bench, cfg)

    # Aborts in the fast-forward, in a re-run load and window, and after the last unload
    cfg = replace(base_config(params, sessions=2), sessions=[target, Session(
        mode=2, diag_session=0, diag_interval=1)] + base_config(params).sessions[2:])
    for kind, where in [("fast_forward", {"session": 1, "offset": 0}),
                        ("fast_forward", {"session": 1, "offset": 5}),
                        ("load", {"session": 1, "load": 0, "offset": 1}),
                        ("window", {"session": 1, "load": 1, "offset": 0}),
                        ("window", {"session": 1, "load": 2, "offset": 1}),
                        ("load", {"session": 1, "load": 2, "offset": 2})]:
        progress(f"abort of a re-run during {kind} {where}")
        await run_with_abort(bench, cfg, kind, **where)


@cocotb.test()
async def timeout(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    for units in (1, 2):
        progress(f"timeout of {units} units in a long session")
        cfg = with_session(base_config(params, sessions=1, timeout=units), 0, patterns=400,
                           reseed=0, checkpoint=0, seed_base=0, golden_base=0)
        bench.cfg = cfg
        await bench.run(cycles=2)
        start = await bench.start_run()
        await bench.run_to_idle(start)
        request = start + units * TIMEOUT_UNIT
        check_full_run(bench, start, {
            "abort": {"request": request, "source": ABORT_TIMEOUT, "effective": True},
            "sessions_started": 1, "sessions_ran": 0, "session_aborted": 0,
            "stop_from_pending": True})
        assert not bench.trace[request]["stop"], "timeout before TIMEOUT * 1024 cycles"

    # A timeout that falls into the exit handshake is ignored
    progress("timeout during the exit handshake")
    bench.ack_rise = TIMEOUT_UNIT + 200
    cfg = base_config(params, sessions=1, timeout=1)
    await run_once(bench, cfg)
    bench.ack_rise = 1


@cocotb.test()
async def tap_reset(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    cfg = base_config(params, sessions=min(2, params.num_sessions))

    progress("TAP reset aborts a run started from the TAP")
    await run_with_abort(bench, cfg, "load", tap=True, source=ABORT_TAP_RESET,
                         session=0, load=1, offset=2)
    assert any(s["tap_started"] for s in bench.trace[-50:]), "TAP start not shown"

    progress("TAP reset during the check of a TAP-started run")
    await run_with_abort(bench, cfg, "check", tap=True, source=ABORT_TAP_RESET, offset=1)

    progress("TAP reset ignored for a run started over APB")
    bench.watch(when(on_load(0, 1), lambda b, c: b.pulse(c + 1, "tap_reset_level", length=40)))
    start = await run_once(bench, cfg)
    assert not bench.trace[start + 1]["tap_started"]
    assert any(s["tap_reset_level"] for s in bench.trace[start:]), "TAP reset was not driven"

    progress("TAP reset ignored during the exit of a TAP-started run")
    await run_with_abort(bench, cfg, "exit", tap=True, source=ABORT_TAP_RESET, offset=1)

    progress("the ABORT key from the bridge reports the key as the source")
    bench.write("rf_abort_tap", 1)
    await run_with_abort(bench, cfg, "load", session=0, load=1, offset=1)
    bench.write("rf_abort_tap", 0)


@cocotb.test()
async def abort_sources_together(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    cfg = with_session(base_config(params, sessions=1, timeout=1), 0, patterns=400, reseed=0,
                       checkpoint=0, seed_base=0, golden_base=0)
    expect = {"sessions_started": 1, "sessions_ran": 0, "session_aborted": 0,
              "stop_from_pending": True}

    # The lowest source code wins when requests meet in one cycle
    for sources, winner in [((ABORT_KEY, ABORT_TAP_RESET, ABORT_TIMEOUT), ABORT_KEY),
                            ((ABORT_KEY, ABORT_TIMEOUT), ABORT_KEY),
                            ((ABORT_TAP_RESET, ABORT_TIMEOUT), ABORT_TAP_RESET)]:
        progress(f"abort sources {sources} in one cycle")
        bench.cfg = cfg
        await bench.run(cycles=2)
        start = await bench.start_run(tap=ABORT_TAP_RESET in sources, cycles_before=3)
        request = start + TIMEOUT_UNIT
        for source in sources:
            if source != ABORT_TIMEOUT:
                abort_at(bench, request, source=source)
        await bench.run_to_idle(start)
        check_full_run(bench, start, dict(expect, abort={"request": request, "source": winner,
                                                         "effective": True}))


@cocotb.test()
async def reset_acknowledge(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    cfg = base_config(params, sessions=1)

    for rise, fall in [(0, 0), (37, 3), (400, 250)]:
        progress(f"rst_ack rises after {rise} and falls after {fall} cycles")
        bench.ack_rise, bench.ack_fall = rise, fall
        await run_once(bench, cfg)

    # Withhold rst_ack and expect one handshake timeout while the block keeps waiting
    progress("rst_ack does not rise")
    bench.ack_rise, bench.ack_fall = None, 2
    bench.cfg = cfg
    start = await bench.start_run()
    await bench.run(until=lambda b: b.trace[-1]["rst_req"], limit=20000)
    request = len(bench.trace) - 1
    # Wait past two watchdog periods to see that the event comes once
    await bench.run(cycles=2 * HANDSHAKE_LIMIT + 300)
    waiting = bench.trace[request:]
    assert all(s["state"] == STATE_EXIT_REQ and s["test_mode"] and s["rst_req"]
               and not s["gates_open"] and s["busy"] for s in waiting), "left the request wait"
    bench.schedule_ack(bench.cycle + 2, 1)
    await bench.run_to_idle(start)
    check_full_run(bench, start, {})

    # Hold rst_ack high and expect one handshake timeout in the second wait
    progress("rst_ack does not fall")
    bench.ack_rise, bench.ack_fall = 3, None
    start = await bench.start_run()
    await bench.run(until=lambda b: b.trace[-1]["state"] == STATE_EXIT_WAIT, limit=20000)
    waiting_from = len(bench.trace) - 1
    await bench.run(cycles=HANDSHAKE_LIMIT + 300)
    waiting = bench.trace[waiting_from:]
    assert all(s["state"] == STATE_EXIT_WAIT and s["busy"] and not s["test_mode"]
               and s["gates_open"] and not s["rst_req"] for s in waiting), "left the release wait"
    bench.schedule_ack(bench.cycle + 2, 0)
    await bench.run_to_idle(start)
    check_full_run(bench, start, {})
    bench.ack_rise, bench.ack_fall = 1, 1


@cocotb.test()
async def reset_in_session(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    every = (1 << params.num_domains) - 1
    sessions = min(2, params.num_sessions)
    for cfg in [base_config(params, sessions=sessions),
                scope_config(params, params.num_domains - 1, sessions=sessions)]:
        bench.cfg = cfg
        start = await bench.start_run()
        loads = {"count": 0}

        def in_load(b):
            loads["count"] += b.trace[-1]["shift_load_start"]
            return loads["count"] >= 3
        await bench.run(until=in_load, limit=20000)
        assert bench.trace[-1]["domain_test"] and bench.trace[-1]["busy"], "not in a session"

        # Assert rst_n between edges and expect the outputs to fall back at once
        progress(f"rst_n low in mid-session of scope {cfg.scope}, "
                 f"{bench.cycle - start} cycles after START")
        await Timer(3, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        mission = {"busy": 0, "test_mode": 0, "scan_on": 0, "gates_open": 1, "rst_req": 0,
                   "sess_start": 0, "tp_load": 0, "state": 0, "stop": 0, "evt_done": 0,
                   "load_first": 0, "interval_end": 0, "reseed_next": 0, "scope": 0,
                   "scope_domain": 0, "domain_test": 0, "iso": 0, "domain_run": every,
                   "rst_domains": every}
        for name, value in mission.items():
            assert bench.read(getattr(dut, f"seq_{name}")) == value, f"seq_{name} during reset"
        for _ in range(3):
            await RisingEdge(dut.clk)
        for name, value in mission.items():
            assert bench.read(getattr(dut, f"seq_{name}")) == value, f"seq_{name} held in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

        # A fresh run passes after the reset
        progress("fresh run after the reset")
        bench = SeqBench(dut, cfg)
        bench.written = {}
        await bench.run(cycles=4)
        await run_once(bench, cfg)


class MemoryStandIn:
    """Stand-in for the memory BIST controller, which ends a session after a fixed time or
    a few cycles after it sees the abort."""

    def __init__(self, length=40, abort_cycles=5, fail=0, repaired=0):
        self.length = length
        self.abort_cycles = abort_cycles
        self.fail = fail
        self.repaired = repaired
        self.starts = []
        self.dones = []
        self.end = None

    def __call__(self, bench, cycle, sample):
        if sample["mb_start"]:
            self.starts.append(cycle)
            self.end = cycle + self.length
        if self.end is not None:
            if sample["mb_abort"]:
                self.end = min(self.end, cycle + self.abort_cycles)
            if cycle + 1 == self.end:
                bench.pulse(self.end, "mb_done")
                if self.fail:
                    bench.pulse(self.end, "mb_res_fail")
                if self.repaired:
                    bench.pulse(self.end, "mb_res_repaired")
                self.dones.append(self.end)
                self.end = None
        return False


def memory_session(**fields):
    values = dict(mode=3, mem_mode=1, mem_algorithm=1, mem_backgrounds=0x3, mem_set=0x1)
    values.update(fields)
    return values


def check_memory_run(bench, start, memory, index, *, aborted=False):
    """One memory session at `index`: start, test points, results and the end of the run."""
    trace = bench.trace
    end = first_where(trace, lambda s: s["evt_done"] or s["evt_cfg_error"], start + 1)
    assert end is not None, "run never ended"
    starts = cycles_where(trace, "mb_start", start, end)
    assert starts == memory.starts[-1:], f"memory starts {starts}, stand-in saw {memory.starts}"
    launch = starts[0]
    sample = trace[launch]
    assert sample["session"] == index, f"memory start in session {sample['session']}"
    assert sample["scan_on"] and sample["test_mode"] and not sample["gates_open"]
    assert not trace[launch + 1]["mb_start"], "mb_start is not a pulse"
    assert all(trace[c]["session"] != index for c in cycles_where(trace, "sess_start", start, end)), \
        "the shift controller was started for a memory session"

    # Test points clear at the memory session's launch or at entry
    if index == 0:
        entry = first_where(trace, lambda s: s["test_mode"], start)
        assert trace[entry - 1]["tp_clear"] and not trace[entry - 1]["tp_load"], \
            "memory session 0 did not clear the test points at entry"
    else:
        assert sample["tp_clear"] and not sample["tp_load"], \
            "memory session did not clear the test points at its launch"

    # Abort level follows the pending abort
    done = memory.dones[-1]
    assert trace[done]["state"] in (4, 5), f"state {trace[done]['state']} at mb_done"
    if not aborted:
        assert not cycles_where(trace, "mb_abort", start, end), "mb_abort without an abort"

    # Result pulses in the cycle after mb_done
    result = done + 1
    assert trace[result]["session"] == index
    ran = [c for c in cycles_where(trace, "res_ran", start, end + 1) if trace[c]["session"] == index]
    gone = [c for c in cycles_where(trace, "res_aborted", start, end + 1)
            if trace[c]["session"] == index]
    assert ran == ([] if aborted else [result]), f"res_ran {ran} for the memory session"
    assert gone == ([result] if aborted else []), f"res_aborted {gone} for the memory session"
    assert cycles_where(trace, "res_mem_fail", start, end + 1) == ([result] if memory.fail else [])
    assert cycles_where(trace, "res_mem_repaired", start, end + 1) == \
        ([result] if memory.repaired else [])
    return end


@cocotb.test()
async def memory_sessions(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params

    # A memory session between two logic sessions, or alone in a one-session build
    index = 1 if params.num_sessions >= 3 else 0
    count = 3 if params.num_sessions >= 3 else 1
    cfg = with_session(base_config(params, sessions=count), index, **memory_session())
    assert expected_check(cfg, params) == (0, 0)
    memory = MemoryStandIn(fail=1, repaired=1)
    bench.watch(memory)
    progress(f"memory session {index} of {count}, test with repair, fail and repaired")
    bench.cfg = cfg
    await bench.run(cycles=2)
    start = await bench.start_run()
    await bench.run_to_idle(start)
    end = check_memory_run(bench, start, memory, index)
    check_end_events(bench.trace, end, 0)
    assert len(cycles_where(bench.trace, "res_ran", start, end + 1)) == count
    assert len(cycles_where(bench.trace, "sess_start", start, end)) == count - 1

    # A memory session 0 aborted by the key, which ends the run there
    cfg = with_session(base_config(params, sessions=count), 0, **memory_session(mem_mode=0))
    memory.fail = memory.repaired = 0

    def abort_in_memory(bench_, cycle, sample):
        if sample["mb_start"]:
            abort_at(bench_, cycle + 10)
            return True
        return False

    bench.watch(abort_in_memory)
    progress("memory session 0 aborted by the key")
    bench.cfg = cfg
    await bench.run(cycles=2)
    start = await bench.start_run()
    await bench.run_to_idle(start)
    end = check_memory_run(bench, start, memory, 0, aborted=True)
    trace = bench.trace
    request = memory.starts[-1] + 10
    assert not trace[request]["mb_abort"] and trace[request + 1]["mb_abort"], \
        "mb_abort does not follow the pending abort"
    assert all(trace[c]["mb_abort"] for c in range(request + 1, memory.dones[-1] + 1))
    assert not cycles_where(trace, "sess_start", start, end), "a session ran after the abort"
    check_end_events(trace, end, ABORT_KEY)


@cocotb.test()
async def random_runs(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    rng = make_rng(SEED + 1)
    kinds = ["none", "check", "enter", "lead", "load", "window", "between", "exit", "tap"]
    for number in range(RANDOM_RUNS):
        cfg = random_config(rng, params)
        for index, sess in enumerate(cfg.sessions):
            cfg.sessions[index] = replace(sess, patterns=min(sess.patterns, 6))
            cfg.sessions[index] = replace(cfg.sessions[index], mode=0)
        assert expected_check(cfg, params)[0] == 0
        bench.ack_rise = rng.randint(0, 12)
        bench.ack_fall = rng.randint(0, 12)
        kind = rng.choice(kinds)
        if kind == "between" and cfg.run_sessions < 2:
            kind = "load"
        session = rng.randint(0, cfg.run_sessions - 1)
        sess = cfg.sessions[session]
        progress(f"random run {number + 1}/{RANDOM_RUNS}: {cfg.run_sessions} sessions, "
                 f"DIV select {cfg.div_sel}, abort {kind}")
        if kind == "none":
            await run_once(bench, cfg)
        elif kind == "tap":
            await run_with_abort(bench, cfg, "load", tap=True, source=ABORT_TAP_RESET,
                                 session=session, load=rng.randint(0, sess.patterns),
                                 offset=rng.randint(0, 3))
        elif kind in ("load", "window"):
            await run_with_abort(bench, cfg, kind, session=session,
                                 load=rng.randint(0, sess.patterns), offset=rng.randint(0, 2))
        elif kind == "between":
            await run_with_abort(bench, cfg, kind, session=rng.randint(0, cfg.run_sessions - 2),
                                 offset=rng.randint(0, 3))
        elif kind == "lead":
            await run_with_abort(bench, cfg, kind, session=session, offset=rng.randint(0, 1))
        else:
            await run_with_abort(bench, cfg, kind, offset=rng.randint(0, 1))


@cocotb.test()
async def scope_entry_exit(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    timings = [(1, 1), (0, 0), (23, 9)]
    for domain in range(params.num_domains):
        rise, fall = timings[domain % len(timings)]
        bench.ack_rise, bench.ack_fall = rise, fall
        cfg = scope_config(params, domain, sessions=min(2, params.num_sessions),
                           div_sel=domain % 3)
        progress(f"run of domain {domain}: rst_ack after {rise}, released after {fall}")
        await run_once(bench, cfg)
    bench.ack_rise, bench.ack_fall = 1, 1
    progress("whole-chip run after the runs of one domain")
    await run_once(bench, base_config(params, sessions=1))


@cocotb.test()
async def scope_config_errors(dut):
    bench = await new_bench(dut, RunConfig())
    cases = scope_error_cases(bench.params)
    for number, (name, cfg, code) in enumerate(cases):
        expected, session = expected_check(cfg, bench.params)
        assert expected == code, f"case '{name}' builds code {expected}, meant {code}"
        progress(f"scope case {number + 1}/{len(cases)} '{name}': code {code} session {session}")
        await run_once(bench, cfg)

    # Code 25 comes before the stream codes, which a passing D reaches
    base = scope_config(bench.params, 0, sessions=1)
    bench.write("rf_ssn_source", 1)
    for name, cfg, code in [("D before stream timeout", replace(base, domain=7), 25),
                            ("stream timeout after D", base, 19)]:
        if code == 25 and bench.params.num_domains == 8:
            continue
        progress(f"scope case '{name}': code {code}")
        bench.cfg = cfg
        await bench.run(cycles=2)
        start = await bench.start_run()
        await bench.run_to_idle(start)
        check_check_phase(bench, start, {"kind": "cfg_error", "code": code, "session": 0})
    bench.write("rf_ssn_source", 0)


@cocotb.test()
async def scope_aborts(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    domain = params.num_domains - 1
    cfg = scope_config(params, domain, sessions=min(2, params.num_sessions))
    progress(f"run of domain {domain}: ABORT key in the check")
    await run_with_abort(bench, cfg, "check")
    progress(f"run of domain {domain}: ABORT key in the entry")
    await run_with_abort(bench, cfg, "enter")
    progress(f"run of domain {domain}: ABORT key in load 1")
    await run_with_abort(bench, cfg, "load", session=0, load=1)
    progress(f"run of domain {domain}: TAP reset of a TAP-started run")
    await run_with_abort(bench, cfg, "load", tap=True, source=ABORT_TAP_RESET, session=0, load=2)
    progress(f"run of domain {domain}: ABORT key in the exit")
    await run_with_abort(bench, cfg, "exit")

    # A session far longer than one timeout unit
    progress(f"run of domain {domain}: timeout")
    long_cfg = scope_config(params, domain, sessions=1, timeout=1)
    long_cfg.sessions[0] = scope_session(params, domain, patterns=200)
    bench.cfg = long_cfg
    await bench.run(cycles=2)
    start = await bench.start_run()
    await bench.run_to_idle(start)
    end = check_scope_run(bench, start, {"sessions_started": 1, "sessions_ran": 0})
    assert end > start + TIMEOUT_UNIT, "the run ended before its timeout"
    check_end_events(bench.trace, end, ABORT_TIMEOUT)


@cocotb.test()
async def handshake_retry(dut):
    bench = await new_bench(dut, RunConfig())
    params = bench.params
    trace = bench.trace
    domain = params.num_domains - 1

    progress(f"run of domain {domain}: rst_ack withheld, then a retry")
    start, request, key, release = await withheld_ack_retry(
        bench, scope_config(params, domain, sessions=1))
    end = check_scope_run(bench, start, {"release": release})
    check_end_events(trace, end, 0)

    progress("whole-chip run: rst_ack withheld, then a retry")
    start, request, key, release = await withheld_ack_retry(bench, base_config(params, sessions=1))
    end = first_where(trace, lambda s: s["evt_done"], start + 1)
    assert all(trace[c]["test_mode"] for c in range(request, release)), "test mode fell early"
    assert not trace[release]["test_mode"] and trace[release - 1]["gates_open"], \
        f"no release at {release}"
    assert trace[release]["rst_req"] and not trace[release + 1]["rst_req"], \
        "rst_req does not fall one edge after the release"
    check_chip_domains(bench, start, end)
    check_end_events(trace, end, 0)

    # An ABORT key in the wait for rst_ack to fall is ignored, even after its timeout
    progress(f"run of domain {domain}: rst_ack held high, ABORT key ignored")
    bench.cfg = scope_config(params, domain, sessions=1)
    bench.ack_rise, bench.ack_fall = 3, None
    start = await bench.start_run()
    await bench.run(until=lambda b: b.trace[-1]["state"] == STATE_EXIT_WAIT, limit=20000)
    waiting_from = len(trace) - 1
    bench.pulse(waiting_from + HANDSHAKE_LIMIT + 4, "rf_abort")
    await bench.run(cycles=HANDSHAKE_LIMIT + 20)
    assert all(s["state"] == STATE_EXIT_WAIT and not s["rst_req"] and s["busy"]
               and not s["domain_test"] and not s["iso"] for s in trace[waiting_from:]), \
        "left the release wait"
    bench.schedule_ack(bench.cycle + 2, 0)
    await bench.run_to_idle(start)
    end = check_scope_run(bench, start)
    check_end_events(trace, end, 0)
    bench.ack_rise, bench.ack_fall = 1, 1


# Builds

SOURCES = [
    REPO_ROOT / "rtl" / "tech" / "bdf_sync.v",
    REPO_ROOT / "rtl" / "bdf_seq_check.v",
    REPO_ROOT / "rtl" / "bdf_seq_session.v",
    REPO_ROOT / "rtl" / "bdf_seq_rerun.v",
    REPO_ROOT / "rtl" / "bdf_seq.v",
    REPO_ROOT / "rtl" / "sva" / "bdf_seq_checker.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_seq_cover.sv",
    REPO_ROOT / "dv" / "units" / "seq" / "bdf_seq_bind.sv",
]

SHORT_TESTS = ["config_errors_directed", "multi_session_order", "abort_phases", "timeout",
               "abort_sources_together", "tap_reset", "reset_in_session", "random_runs",
               "rerun_sessions", "memory_sessions", "scope_entry_exit", "scope_config_errors",
               "scope_aborts"]


def domain_tables(domains, ctrl=16, obs=16):
    """Test point domain tables of a build, from the bench's staggered rule."""
    return {"NUM_TP_CTRL": ctrl, "NUM_TP_OBS": obs,
            "TP_CTRL_DOMAIN": tp_domain_parameter(ctrl, domains, TP_CTRL_OFFSET),
            "TP_OBS_DOMAIN": tp_domain_parameter(obs, domains, TP_OBS_OFFSET)}

BUILDS = {
    "small": (dict(domain_tables(2), MAX_CHAIN_LEN=8), None),
    "wide": (dict(domain_tables(8, 256, 70), MAX_CHAIN_LEN=4, NUM_CHANNELS=16, NUM_DOMAINS=8,
                  PRPG_WIDTH=64, NUM_SESSIONS=8, NUM_SEEDS=64, GOLDEN_DEPTH=1024), SHORT_TESTS),
    "narrow": (dict(domain_tables(1, 1, 1), MAX_CHAIN_LEN=2, NUM_CHANNELS=1, NUM_DOMAINS=1,
                    PRPG_WIDTH=16, NUM_SESSIONS=1, NUM_SEEDS=1, GOLDEN_DEPTH=1),
               ["config_errors_directed", "config_errors_random", "abort_phases", "timeout",
                "memory_sessions", "scope_entry_exit", "scope_config_errors", "scope_aborts"]),
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_bdf_seq(build, **kwargs):
    parameters, testcase = BUILDS[build]
    run_cocotb(
        "bdf_seq",
        SOURCES,
        __name__,
        includes=[REPO_ROOT / "rtl" / "include"],
        parameters=parameters,
        testcase=testcase,
        build_name=f"bdf_seq_{build}",
        **kwargs,
    )


@pytest.mark.regress
def test_bdf_seq_second_seed():
    test_bdf_seq("small", verilator_seed=590891723, run_name="second_seed")
