"""Stream run timing and flow control of the sequencer and the timing engine"""

import random
from dataclasses import replace

import cocotb
import pytest

from dv.common.runner import REPO_ROOT, run_cocotb
from stream_bench import (Session, StreamBench, StreamConfig, bandwidth_slack, ceil_div,
                          expected_check, expected_timeline, measured_timeline, progress,
                          rerun_patterns)

RANDOM_CHECKS = 150


# Runs that cover every session kind, each DIV, the lead-in extension and the fast-forward
TIMELINE_CONFIGS = [
    StreamConfig(sessions=[Session(mode=1, patterns=2), Session(mode=0, patterns=1),
                           Session(mode=1, patterns=1, init=5)], div_sel=1, packet_m1=0),
    StreamConfig(sessions=[Session(mode=0, patterns=6, reseed=2, checkpoint=3),
                           Session(mode=2, diag_session=0, diag_interval=1),
                           Session(mode=1, patterns=1, init=3)], div_sel=0, packet_m1=0),
    StreamConfig(sessions=[Session(mode=2, diag_session=1, diag_interval=1),
                           Session(mode=0, patterns=7, reseed=0, checkpoint=2),
                           Session(mode=3), Session(mode=1, patterns=3, init=5)],
                 div_sel=2, packet_m1=3),
    StreamConfig(sessions=[Session(mode=2, diag_session=1, diag_interval=2),
                           Session(mode=0, patterns=7, reseed=3, checkpoint=2),
                           Session(mode=1, patterns=1, init=16, domains=1)],
                 div_sel=2, packet_m1=2, se_pre=3, se_post=5),
    StreamConfig(sessions=[Session(mode=1, patterns=2, init=4), Session(mode=3)], div_sel=1,
                 packet_m1=1),
]

MEMORY_CYCLES = 40


def memory_stand_in(bench, cycle):
    """Raise mb_done for one cycle MEMORY_CYCLES after each memory session starts."""
    starts = bench.edges("mb_start")
    return any(cycle == start + MEMORY_CYCLES for start in starts)


async def check_timeline(dut, cfg, *, pin=False):
    bench = StreamBench(dut, cfg, mb_done=memory_stand_in)
    await bench.reset()
    await bench.run()
    assert not bench.edges("cfg_error"), f"configuration error {bench.edges('cfg_code')}"
    measured = measured_timeline(bench)
    # mb_done rises at the edge at which the controller's cut_se rises
    memory_ends = [start + MEMORY_CYCLES for start in bench.edges("mb_start")]
    if pin:
        fixed = expected_timeline(cfg, bench.params, measured["start"], memory_ends)
        assert measured["entry"] < fixed["entry"], "pin-mode run waited for the entry edge"
    expected = expected_timeline(cfg, bench.params, measured["start"], memory_ends,
                                 entry=measured["entry"] if pin else None)
    assert measured["entry"] == expected["entry"], \
        f"test entry at {measured['entry']}, expected {expected['entry']}"
    for index, (got, want) in enumerate(zip(measured["sessions"], expected["sessions"])):
        pulses = [edge for edge in got["pulses"] if measured["exit"] is None or
                  edge < measured["exit"]]
        if want["first"] is None:
            assert not pulses or cfg.session(index).mode == 3
            continue
        assert pulses[0] == want["first"], \
            f"session {index}: shift pulse 0 at {pulses[0]}, expected {want['first']}"
        assert pulses[-1] == want["last"], \
            f"session {index}: last shift pulse at {pulses[-1]}, expected {want['last']}"
        if want["init"] is not None:
            assert got["inits"][0] == want["init"], \
                f"session {index}: first INIT edge {got['inits'][0]}, expected {want['init']}"
    assert len(measured["sessions"]) == len(expected["sessions"])
    assert measured["exit"] == expected["exit"], \
        f"exit stop at {measured['exit']}, expected {expected['exit']}"
    assert bench.edges("res_ran") == list(range(len(cfg.sessions)))
    return bench


@cocotb.test()
async def stream_timeline(dut):
    """Every edge of the table for runs that never wait."""
    for number, cfg in enumerate(TIMELINE_CONFIGS):
        progress(f"timeline run {number}: DIV {cfg.div}, PACKET_CYCLES {cfg.packet_cycles}, "
                 f"modes {[sess.mode for sess in cfg.sessions]}")
        await check_timeline(dut, cfg)
    progress("the same edges from test entry in pin mode, without the lead-in extension")
    for cfg in TIMELINE_CONFIGS:
        await check_timeline(dut, replace(cfg, stream=0), pin=True)


def words_of_run(cfg, params):
    """Receive words that the top-up sessions of a complete run take."""
    return sum((cfg.session(index).patterns + 1) *
               (params.max_chain_len + cfg.init_effective(cfg.session(index), params))
               for index in range(len(cfg.sessions)) if cfg.session(index).mode == 1)


def raw_words_of_run(cfg, params):
    return sum(rerun_patterns(cfg, cfg.session(index)) * params.raw_periods
               for index in range(len(cfg.sessions)) if cfg.session(index).mode == 2)


def capture_pulses(bench, w0, cfg, sess):
    """Capture pulse edges of each domain in the window that starts at W0."""
    counts = []
    for domain in range(bench.params.num_domains):
        if not (sess.domains >> domain) & 1:
            counts.append([])
            continue
        start = (sess.pulse_start >> (4 * domain)) & 0xF
        count = ((sess.pulse_count >> (2 * domain)) & 3) + 1
        slots = range(w0 + cfg.se_pre + start, w0 + cfg.se_pre + start + count)
        counts.append([edge for edge in bench.edges(f"pulse{domain}") if edge in slots])
    return counts


WAIT_CONFIG = StreamConfig(
    sessions=[Session(mode=1, patterns=3, init=16), Session(mode=0, patterns=7, checkpoint=2),
              Session(mode=2, diag_session=1, diag_interval=1), Session(mode=1, patterns=4, init=3)],
    div_sel=1, packet_m1=0)


@cocotb.test()
async def stream_waits(dut):
    """Loads, INIT steps and raw unloads wait for the stream and then go on."""
    rng = random.Random(7)
    kinds = set()
    by_div = {}
    # The bound clock controller checker follows every stretched shift period at each DIV
    rates = [(1, 0.3, 0.1), (1, 0.6, 0.4), (1, 0.1, 0.05), (0, 0.3, 0.1), (2, 0.08, 0.05)]
    for div_sel, supply_rate, drain_rate in rates:
        # Keep the session timeout well past the slowest run
        cfg = replace(WAIT_CONFIG, div_sel=div_sel, timeout=1024)
        progress(f"waits at DIV {cfg.div} with a word in {supply_rate:.0%} and a free entry in "
                 f"{drain_rate:.0%} of the cycles")
        bench = StreamBench(dut, cfg, supply=lambda b, c: rng.random() < supply_rate,
                            drain=lambda b, c: rng.random() < drain_rate)
        await bench.reset()
        await bench.run(limit=400000)
        params = bench.params
        seen = {name for name in ["shift_load_wait", "shift_init_wait", "shift_raw_wait"]
                if bench.edges(name)}
        kinds |= seen
        by_div[cfg.div] = by_div.get(cfg.div, set()) | seen
        assert bench.edges("res_ran") == list(range(len(cfg.sessions)))
        assert not bench.edges("res_aborted") and not bench.edges("shift_cut")
        assert len(bench.edges("shift_rx_take")) == words_of_run(cfg, params), \
            f"{len(bench.edges('shift_rx_take'))} words taken"
        assert len(bench.edges("shift_tx_push")) == raw_words_of_run(cfg, params)
        # Every window keeps its capture pulses at their edges from W0
        for w0 in bench.edges("shift_window_w0"):
            session = max(i for i, lead in enumerate(bench.edges("sess_start")) if lead < w0)
            sess = cfg.applied(session)
            for domain, pulses in enumerate(capture_pulses(bench, w0, cfg, sess)):
                if (sess.domains >> domain) & 1:
                    assert len(pulses) == ((sess.pulse_count >> (2 * domain)) & 3) + 1, \
                        f"window at {w0}: domain {domain} pulses {pulses}"
    assert len(kinds) == 3, f"only these waits happened: {sorted(kinds)}"
    for div, seen in by_div.items():
        assert {"shift_load_wait", "shift_raw_wait"} <= seen, f"DIV {div}: only {sorted(seen)}"


def starve_after(words):
    """Supply the first `words` words of the run, then nothing."""
    def supply(bench, cycle):
        return len(bench.edges("shift_rx_take")) + bench.read(bench.dut.tb_rx_count) < words
    return supply


def stall_once(words, cycles):
    """Supply `words` words, then the rest once an INIT step has waited `cycles` cycles."""
    def supply(bench, cycle):
        arrived = len(bench.edges("shift_rx_take")) + bench.read(bench.dut.tb_rx_count)
        return arrived < words or len(bench.edges("shift_init_wait")) >= cycles
    return supply


@cocotb.test()
async def stream_long_init_wait(dut):
    """INIT waits longer than the gap counter's range, in the lead-in and in a window."""
    params = StreamBench(dut, StreamConfig()).params
    length = params.max_chain_len
    for div_sel in (0, 2):
        cfg = StreamConfig(sessions=[Session(mode=1, patterns=3, init=16)], div_sel=div_sel,
                           packet_m1=0)
        for place, words in (("lead-in", 3), ("window 1", 16 + length + 3)):
            progress(f"DIV {cfg.div}: 300 cycles without a word at INIT word 3 of the {place}")
            bench = StreamBench(dut, cfg, supply=stall_once(words, 300))
            await bench.reset()
            await bench.run()
            waited = len(bench.edges("shift_init_wait"))
            assert waited >= 300, f"only {waited} cycles of INIT wait"
            assert bench.edges("res_ran") == [0] and not bench.edges("res_aborted")
            assert len(bench.edges("shift_rx_take")) == words_of_run(cfg, params), \
                f"{len(bench.edges('shift_rx_take'))} words taken"
            sess = cfg.session(0)
            for w0 in bench.edges("shift_window_w0"):
                for domain, pulses in enumerate(capture_pulses(bench, w0, cfg, sess)):
                    assert len(pulses) == ((sess.pulse_count >> (2 * domain)) & 3) + 1, \
                        f"window at {w0}: domain {domain} pulses {pulses}"


def abort_when(condition):
    """Press ABORT for one cycle the first time condition holds."""
    state = {"done": False}

    def abort(bench, cycle):
        if not state["done"] and condition(bench):
            state["done"] = True
            return True
        return False
    return abort


async def run_abort(dut, cfg, **options):
    bench = StreamBench(dut, cfg, **options)
    await bench.reset()
    await bench.run()
    assert bench.edges("done") and bench.edges("abort_pending"), "run not aborted"
    return bench


def exit_stop(bench):
    return [edge for edge, level in bench.edges("se_change") if level == 0][-1]


@cocotb.test()
async def stream_aborts(dut):
    """An abort ends a load or raw-unload wait at once, and an INIT wait after SE_POST."""
    params = StreamBench(dut, WAIT_CONFIG).params
    length = params.max_chain_len
    cfg = StreamConfig(sessions=[Session(mode=1, patterns=3, init=16)], div_sel=1,
                       packet_m1=0, se_post=3)

    # Load wait: words run out in the middle of load 1
    progress("abort during a load wait")
    words = 2 * (16 + length) - 3
    bench = await run_abort(dut, cfg, supply=starve_after(words),
                            abort_at=abort_when(lambda b: len(b.edges("shift_load_wait")) > 5))
    pending = bench.edges("abort_pending")[0]
    assert bench.edges("shift_load_wait")[-1] >= pending - 1
    assert bench.edges("shift_cut"), "load wait not cut"
    assert exit_stop(bench) == pending + 3, f"stop at {exit_stop(bench)}, pending at {pending}"
    assert not [edge for edge in bench.edges("pulse") if pending < edge < exit_stop(bench)]
    assert bench.edges("res_aborted") == [0] and not bench.edges("res_ran")
    assert len(bench.edges("shift_window_w0")) == 1, "the interrupted load was captured"

    # INIT wait inside the capture window: words run out after INIT word 2 of window 1
    progress("abort during an INIT wait that overlaps the capture slots")
    words = (16 + length) + 3
    bench = await run_abort(dut, cfg, supply=starve_after(words),
                            abort_at=abort_when(lambda b: bool(b.edges("shift_init_wait"))))
    w0 = bench.edges("shift_window_w0")[-1]
    sess = cfg.session(0)
    end = w0 + cfg.se_pre + sess.slots(params) + cfg.se_post
    assert bench.edges("abort_pending")[0] < end - 1, "abort came after the capture slots"
    assert exit_stop(bench) == end + 2, f"stop at {exit_stop(bench)}, expected {end + 2}"
    for domain, pulses in enumerate(capture_pulses(bench, w0, cfg, sess)):
        assert len(pulses) == ((sess.pulse_count >> (2 * domain)) & 3) + 1, \
            f"domain {domain} lost capture pulses: {pulses}"
    assert bench.edges("res_aborted") == [0] and bench.edges("shift_cut")

    # INIT wait that lasts past slice 0's own edge, with SE_POST longer than half a period
    progress("abort during an INIT wait that lasts past the slice 0 edge")
    late = StreamConfig(sessions=[Session(mode=1, patterns=3, init=3)], div_sel=0, packet_m1=0,
                        se_post=5)
    words = (3 + length) + 1
    bench = await run_abort(dut, late, supply=starve_after(words),
                            abort_at=abort_when(lambda b: bool(b.edges("shift_init_wait"))))
    w0 = bench.edges("shift_window_w0")[-1]
    end = w0 + late.se_pre + late.session(0).slots(params) + late.se_post
    assert exit_stop(bench) == end + 2, f"stop at {exit_stop(bench)}, expected {end + 2}"
    assert bench.edges("res_aborted") == [0]

    # Raw-unload wait: the transmit FIFO never frees an entry
    progress("abort during a raw-unload wait")
    rerun = StreamConfig(sessions=[Session(mode=2, diag_session=1), Session(mode=0, patterns=2)],
                         div_sel=0, packet_m1=0)
    bench = await run_abort(dut, rerun, drain=lambda b, c: False,
                            abort_at=abort_when(lambda b: len(b.edges("shift_raw_wait")) > 3))
    pending = bench.edges("abort_pending")[0]
    assert len(bench.edges("shift_tx_push")) == 8
    assert exit_stop(bench) == pending + 3, f"stop at {exit_stop(bench)}, pending at {pending}"
    assert bench.edges("res_aborted") == [0]

    # Abort while a passed run waits for its entry edge
    progress("abort while waiting for the entry edge")
    bench = await run_abort(dut, cfg, abort_at=lambda b, c: c == 100)
    assert bench.edges("check_passed") and not bench.edges("gates_closed")
    assert bench.edges("abort_source") == [1] and not bench.edges("sess_start")

    # Timeout and stream error during a load wait
    progress("timeout during a load wait")
    timed = StreamConfig(sessions=[Session(mode=1, patterns=3, init=16)], div_sel=1,
                         packet_m1=0, timeout=1)
    bench = await run_abort(dut, timed, supply=starve_after(20))
    assert bench.edges("abort_source") == [3]
    assert exit_stop(bench) == bench.edges("abort_pending")[0] + 3
    progress("stream error during a load wait")
    bench = StreamBench(dut, cfg, supply=starve_after(20))
    await bench.reset()
    overrun_at = 420

    def drive_overrun(bench, cycle):
        bench.dut.ssn_overrun.value = int(cycle >= overrun_at)
        return False
    bench.abort_at = drive_overrun
    await bench.run()
    assert bench.edges("abort_source") == [4]
    assert exit_stop(bench) == bench.edges("abort_pending")[0] + 3


def base_check_config(**overrides):
    cfg = StreamConfig(sessions=[Session(mode=1, patterns=1, init=4), Session(mode=0, patterns=3),
                                 Session(mode=2, diag_session=1), Session(mode=0, patterns=1)],
                       div_sel=1, packet_m1=0)
    for name, value in overrides.items():
        setattr(cfg, name, value)
    return cfg


def with_session(cfg, index, **fields):
    sess = replace(cfg.sessions[index], **fields)
    cfg.sessions = cfg.sessions[:index] + [sess] + cfg.sessions[index + 1:]
    return cfg


CHECK_CASES = [
    ("passing stream run", base_check_config(), (0, 0)),
    ("SE_POST before the timeout", base_check_config(se_post=0, timeout=0), (4, 0)),
    ("timeout off", base_check_config(timeout=0, overrun=1), (19, 0)),
    ("overrun before the field", base_check_config(overrun=1, offset=8000), (20, 0)),
    ("field past the packet", base_check_config(offset=3), (21, 0)),
    ("field that just fits", base_check_config(offset=2), (0, 0)),
    ("field ignored with the node off", base_check_config(offset=8000, node_en=0), (22, 0)),
    ("pattern count before the receive part",
     with_session(base_check_config(rx_en=0), 0, patterns=0), (6, 0)),
    ("receive part off", base_check_config(rx_en=0, packet_m1=5), (22, 0)),
    ("transmit part off", base_check_config(tx_en=0), (23, 2)),
    ("interval before the transmit part",
     with_session(base_check_config(tx_en=0), 2, diag_interval=1), (15, 2)),
    ("packet longer than the shift period", base_check_config(packet_m1=4), (24, 0)),
    ("packets over the pattern period", with_session(base_check_config(packet_m1=3), 0, init=16),
     (24, 0)),
    ("INIT over 16", with_session(base_check_config(div_sel=2, packet_m1=0), 0, init=17),
     (24, 0)),
    ("INIT of 16", with_session(base_check_config(div_sel=2, packet_m1=0), 0, init=16), (0, 0)),
    ("packets that just fit the pattern period",
     with_session(base_check_config(packet_m1=1), 0, init=12), (0, 0)),
    ("one packet over the pattern period",
     with_session(base_check_config(packet_m1=1), 0, init=13), (24, 0)),
    ("top-up after a slow re-run",
     StreamConfig(sessions=[Session(mode=2, diag_session=1), Session(mode=0, patterns=1),
                            Session(mode=1, patterns=1, init=4)], div_sel=0, packet_m1=3),
     (24, 2)),
    ("slow re-run alone", StreamConfig(sessions=[Session(mode=2, diag_session=1),
                                                 Session(mode=0, patterns=1)],
                                       div_sel=0, packet_m1=3), (0, 0)),
    ("pin mode ignores the stream fields",
     base_check_config(stream=0, timeout=0, overrun=1, rx_en=0, tx_en=0, packet_m1=7), (0, 0)),
]


def receive_only(**overrides):
    """One top-up session on a node with only its receive part enabled."""
    cfg = StreamConfig(sessions=[Session(mode=1, patterns=1, init=4)], tx_en=0)
    for name, value in overrides.items():
        setattr(cfg, name, value)
    return cfg


# Cases for the large build: 16 channels and 8 lanes, so the in part of 17 bits needs three
# bus cycles, and both parts need five
LARGE_CHECK_CASES = [
    ("DIV 2 on 8 lanes, in part in 3 cycles", receive_only(div_sel=0, packet_m1=2), (24, 0)),
    ("DIV 2 on 8 lanes, 2 cycles too short for the in part",
     receive_only(div_sel=0, packet_m1=1), (21, 0)),
    ("DIV 2 on 8 lanes with the default INIT", with_session(receive_only(div_sel=0, packet_m1=2),
                                                             0, init=0), (24, 0)),
    ("DIV 4 with a packet of 3 cycles", receive_only(div_sel=1, packet_m1=2), (0, 0)),
    ("DIV 8 with a packet of 3 cycles", receive_only(div_sel=2, packet_m1=2), (0, 0)),
    ("in part ending on the last bit of 3 cycles", receive_only(div_sel=1, packet_m1=2, offset=7),
     (0, 0)),
    ("in part one bit past 3 cycles", receive_only(div_sel=1, packet_m1=2, offset=8), (21, 0)),
    ("DIV 4, 4 cycles, pattern period just long enough",
     receive_only(div_sel=1, packet_m1=3, se_pre=10, se_post=10), (0, 0)),
    ("DIV 4, 4 cycles, pattern period one cycle short",
     receive_only(div_sel=1, packet_m1=3, se_pre=10, se_post=9), (24, 0)),
    ("DIV 4, 5 cycles", receive_only(div_sel=1, packet_m1=4), (24, 0)),
    ("DIV 8, 8 cycles, pattern period just long enough",
     with_session(receive_only(div_sel=2, packet_m1=7, se_pre=10, se_post=10), 0, init=1),
     (0, 0)),
    ("DIV 8, 8 cycles, pattern period one cycle short",
     with_session(receive_only(div_sel=2, packet_m1=7, se_pre=10, se_post=9), 0, init=1),
     (24, 0)),
    ("DIV 8, INIT of 16", with_session(receive_only(div_sel=2, packet_m1=2), 0, init=16), (0, 0)),
    ("DIV 8, INIT of 17", with_session(receive_only(div_sel=2, packet_m1=2), 0, init=17),
     (24, 0)),
    ("slow re-run alone", StreamConfig(sessions=[Session(mode=2, diag_session=1),
                                                 Session(mode=0, patterns=1)],
                                       div_sel=1, packet_m1=4), (0, 0)),
    ("top-up after a slow re-run",
     StreamConfig(sessions=[Session(mode=2, diag_session=1), Session(mode=0, patterns=1),
                            Session(mode=1, patterns=1, init=4)], div_sel=1, packet_m1=4),
     (24, 2)),
]

# Directed cases of each build, keyed by NUM_CHANNELS and SSN_WIDTH
DIRECTED_CASES = {(2, 8): CHECK_CASES, (16, 8): LARGE_CHECK_CASES}


def random_check_config(rng, params):
    sessions = []
    for _ in range(rng.randint(1, params.num_sessions)):
        mode = rng.choice([0, 1, 1, 2, 3])
        sess = Session(mode=mode, patterns=rng.choice([0, 1, 2, 3]), init=rng.choice([0, 3, 9, 17]),
                       reseed=rng.choice([0, 1, 2]), checkpoint=rng.choice([0, 1, 2]),
                       seed_base=rng.choice([0, 2, 7]), domains=rng.choice([1, 2, 3, 4]),
                       pulse_start=rng.choice([0x20, 0xF0]),
                       diag_session=rng.randint(0, params.num_sessions - 1),
                       diag_interval=rng.choice([0, 1, 3]), mem_mode=rng.choice([0, 0, 3]),
                       mem_set=rng.choice([0, 1, 2]))
        sessions.append(sess)
    return StreamConfig(sessions=sessions, div_sel=rng.randint(0, 2),
                        se_pre=rng.choice([0, 1, 2]), se_post=rng.choice([0, 1, 5]),
                        timeout=rng.choice([0, 64, 64]), stream=rng.choice([0, 1, 1]),
                        node_en=rng.choice([0, 1, 1]), rx_en=rng.choice([0, 1, 1]),
                        tx_en=rng.choice([0, 1, 1]), packet_m1=rng.choice([0, 0, 1, 2, 7, 255]),
                        offset=rng.choice([0, 3, 12, 2040]), overrun=rng.choice([0, 0, 0, 1]))


async def check_code_of(dut, cfg):
    """Run START and return the code and session, aborting a run that passes."""
    bench = StreamBench(dut, cfg, abort_at=lambda b, c: bool(b.edges("gates_closed")),
                        mb_done=memory_stand_in)
    await bench.reset()
    await bench.run()
    if bench.edges("cfg_error"):
        return bench, (bench.edges("cfg_code")[0], bench.edges("cfg_session")[0])
    assert bench.edges("gates_closed"), "run neither failed the check nor entered test mode"
    if cfg.stream:
        start = bench.edges("start")[0]
        expected = start + 64 * (bench.params.num_sessions + 1)
        assert bench.edges("gates_closed")[0] == expected, "stream run missed its entry edge"
        steps = sum({0: 5, 1: 9, 2: 23, 3: 5}[sess.mode] for sess in cfg.sessions)
        assert bench.edges("check_passed") == [start + steps], \
            f"check passed at {bench.edges('check_passed')}, {steps} steps after {start}"
    return bench, (0, 0)


@cocotb.test()
async def stream_config_check(dut):
    """Codes 19 to 24 in their order among the other codes."""
    params = StreamBench(dut, StreamConfig()).params
    for name, cfg, (code, session) in DIRECTED_CASES[(params.num_channels, params.ssn_width)]:
        assert expected_check(cfg, params) == (code, session), f"case '{name}' builds another code"
        _, got = await check_code_of(dut, cfg)
        progress(f"{name}: code {got[0]} session {got[1]}")
        assert got == (code, session), f"case '{name}': code {got}, expected {(code, session)}"
    rng = random.Random(11)
    seen = set()
    for number in range(RANDOM_CHECKS):
        cfg = random_check_config(rng, params)
        expected = expected_check(cfg, params)
        _, got = await check_code_of(dut, cfg)
        assert got == expected, f"random run {number} {cfg}: code {got}, expected {expected}"
        seen.add(got[0])
    progress(f"random runs gave codes {sorted(seen)}")


def window_fields(target, half):
    """SE_PRE, SE_POST and first slot of domain 0 that give a capture window of target."""
    for se_pre in range(1, 16):
        for se_post in range(1, 16):
            for start in range(13):
                if se_pre + start + 1 + max(se_post, half) == target:
                    return se_pre, se_post, start
    return None


def boundary_configs(params):
    """Top-up runs at every DIV and PACKET_CYCLES whose in part fits, with the pattern-period
    rule met exactly and missed by one cycle where the fields can reach it, and INIT at 16 and
    17."""
    smallest = ceil_div(params.num_channels + 1, params.ssn_width)
    configs = []
    for div_sel, div in ((0, 2), (1, 4), (2, 8)):
        for packet in range(smallest, div + 2):
            for init in (1, 4, 16, 17):
                base = StreamConfig(sessions=[Session(mode=1, patterns=1, init=init, domains=1,
                                                      pulse_count=0, pulse_start=0)],
                                    div_sel=div_sel, packet_m1=packet - 1, tx_en=0)
                configs.append(base)
                for slack in (0, -1):
                    # Find the window that leaves this slack
                    probe = replace(base)
                    window = slack - bandwidth_slack(probe, probe.session(0), params) + \
                        probe.window(probe.session(0), params)
                    fields = window_fields(window, div // 2) if window >= init else None
                    if fields is None:
                        continue
                    se_pre, se_post, start = fields
                    cfg = replace(base, se_pre=se_pre, se_post=se_post,
                                  sessions=[replace(base.sessions[0], pulse_start=start)])
                    if bandwidth_slack(cfg, cfg.session(0), params) == slack:
                        configs.append(cfg)
    return configs


@cocotb.test()
async def stream_bandwidth_rule(dut):
    """Code 24 against the rule at its edges for every DIV and packet length of the build."""
    params = StreamBench(dut, StreamConfig()).params
    configs = boundary_configs(params)
    counts = {}
    edges = 0
    for cfg in configs:
        expected = expected_check(cfg, params)
        _, got = await check_code_of(dut, cfg)
        sess = cfg.session(0)
        slack = bandwidth_slack(cfg, sess, params)
        edges += slack in (0, -1)
        assert got == expected, (f"DIV {cfg.div}, PACKET_CYCLES {cfg.packet_cycles}, INIT "
                                 f"{sess.init}, window {cfg.window(sess, params)}, slack {slack}: "
                                 f"code {got}, expected {expected}")
        counts[got[0]] = counts.get(got[0], 0) + 1
    assert edges, "no configuration reached the pattern-period limit"
    progress(f"{len(configs)} runs, {edges} at the pattern-period limit, codes {counts}")


SOURCES = [
    REPO_ROOT / "rtl" / "tech" / "bdf_sync.v",
    REPO_ROOT / "rtl" / "tech" / "bdf_clock_gate.v",
    REPO_ROOT / "rtl" / "bdf_seq_check.v",
    REPO_ROOT / "rtl" / "bdf_seq_session.v",
    REPO_ROOT / "rtl" / "bdf_seq_rerun.v",
    REPO_ROOT / "rtl" / "bdf_seq.v",
    REPO_ROOT / "rtl" / "bdf_shift_ctrl.v",
    REPO_ROOT / "rtl" / "bdf_occ.v",
    REPO_ROOT / "rtl" / "sva" / "bdf_seq_checker.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_seq_cover.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_shift_checker.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_occ_checker.sv",
    REPO_ROOT / "dv" / "units" / "seq" / "bdf_seq_bind.sv",
    REPO_ROOT / "dv" / "units" / "seq" / "bdf_tb_seq_stream.sv",
]

# The large build has the large die's chain length and stream fields, and runs only the
# configuration check, because its sessions would be long
LARGE = {"MAX_CHAIN_LEN": 1024, "NUM_CHAINS": 512, "NUM_CHANNELS": 16, "NUM_DOMAINS": 8,
         "PRPG_WIDTH": 64, "NUM_SESSIONS": 8, "NUM_SEEDS": 32, "GOLDEN_DEPTH": 256,
         "NUM_MEMS": 16, "SSN_WIDTH": 8}

BUILDS = {
    "small": ({"MAX_CHAIN_LEN": 8, "NUM_CHAINS": 4}, None),
    "large": (LARGE, ["stream_config_check", "stream_bandwidth_rule"]),
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_seq_stream(build):
    parameters, testcase = BUILDS[build]
    run_cocotb(
        "bdf_tb_seq_stream",
        SOURCES,
        __name__,
        includes=[REPO_ROOT / "rtl" / "include"],
        parameters=parameters,
        testcase=testcase,
    )
