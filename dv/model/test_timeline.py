# Pattern timeline tests

import itertools

import numpy as np
import pytest

from dv.model import timeline
from dv.model.regs import MODE_TOPUP, Globals, Session

REFERENCE = dict(NUM_CHAINS=64, MAX_CHAIN_LEN=128, NUM_CHANNELS=4, NUM_DOMAINS=4,
                 PRPG_WIDTH=32, MISR_WIDTH=32)


def progress(message):
    print(f"[test_timeline] {message}", flush=True)


def test_reference_window_example():
    # Three domains of two pulses in slots 0 to 3 at DIV 2 with SE_PRE = SE_POST = 1
    session = Session(domains=0b0111, pulse_count=[2, 2, 2, 1] + [1] * 4,
                      pulse_start=[0, 1, 2, 0] + [0] * 4)
    line = timeline.LoadTimeline.for_session(Globals(div_sel=0), session, REFERENCE)
    assert line.nslot == 4
    assert line.window == 6
    assert line.period == 128 * 2 + 6
    progress("reference configuration window is 6 cycles")


def test_init_eff():
    assert timeline.init_eff(0, 32, 4, 2) == 8
    assert timeline.init_eff(0, 32, 3, 4) == 11
    assert timeline.init_eff(5, 32, 4, 2) == 5

    # Limit the default to four shift periods, never an explicit INIT
    assert [timeline.init_eff(0, 32, 2, div) for div in (2, 4, 8)] == [8, 16, 16]
    assert [timeline.init_eff(0, 64, 1, div) for div in (2, 4, 8)] == [8, 16, 32]
    assert timeline.init_eff(0, 64, 16, 2) == 4
    assert timeline.init_eff(40, 32, 2, 2) == 40


@pytest.mark.parametrize("div_sel", [0, 1, 2])
def test_default_init_overhead(div_sel):
    # Shortest capture program at the default INIT, every ring width and channel count
    session = Session(mode=MODE_TOPUP, domains=1, pulse_count=[1] * 8, pulse_start=[0] * 8)
    run = Globals(div_sel=div_sel, se_pre=1, se_post=1)
    for width, channels in itertools.product(range(16, 65), range(1, 17)):
        params = dict(REFERENCE, PRPG_WIDTH=width, NUM_CHANNELS=channels)
        line = timeline.LoadTimeline.for_session(run, session, params)
        assert line.init == min(-(-width // channels), 4 * line.div)
        assert line.period - line.length * line.div <= 4 * line.div, (width, channels)
    progress(f"DIV {line.div}: default INIT within four shift periods for widths 16 to 64 "
             "and 1 to 16 channels")


def programs():
    rng = np.random.default_rng(8)
    for _ in range(60):
        domains = int(rng.integers(1, 16))
        counts = [int(v) for v in rng.integers(1, 5, 8)]
        starts = [int(v) for v in rng.integers(0, 13, 8)]
        yield Session(domains=domains, pulse_count=counts, pulse_start=starts)


@pytest.mark.parametrize("div_sel", [0, 1, 2])
def test_timeline_properties(div_sel):
    div = {0: 2, 1: 4, 2: 8}[div_sel]
    half = div // 2
    checked = 0
    for session, se_pre, se_post in itertools.product(programs(), (1, 2, 5), (1, 3, 15)):
        run = Globals(div_sel=div_sel, se_pre=se_pre, se_post=se_post)
        line = timeline.LoadTimeline.for_session(run, session, dict(REFERENCE, MAX_CHAIN_LEN=16))
        pulses = line.shift_pulses()
        captures = sorted({e for d in range(4) for e in line.capture_pulses(d)})

        # Period and window start
        assert line.next_load() - pulses[0] == line.period == 16 * div + line.window
        assert line.w0 == pulses[-1] + div

        # cut_si changes and cut_so samples half a shift period from every pulse
        edges = [line.slice_edge(t) for t in range(16)]
        assert all(pulses[t] - edges[t] == half for t in range(16))
        assert all(edges[t] - pulses[t - 1] == half for t in range(1, 16))
        next_slice0 = line.next_load() - half
        assert not set(edges + [next_slice0]) & set(pulses + captures + [line.next_load()])

        # Next unload slice 0 is sampled at least one cycle after the last capture
        assert next_slice0 == line.w0 + line.window - half
        if captures:
            assert next_slice0 >= captures[-1] + 1

        # Capture pulses are consecutive inside the scan-enable low window
        for d in session.domain_list():
            pulses_d = line.capture_pulses(d)
            assert len(pulses_d) == session.pulse_count[d]
            assert pulses_d == list(range(pulses_d[0], pulses_d[0] + len(pulses_d)))
            assert line.se_fall(d) < pulses_d[0] and pulses_d[-1] < line.se_rise(d)
            assert line.se_fall(d) + se_pre <= pulses_d[0]

            # Scan enable rises at least SE_POST full cycles before the next shift pulse
            assert line.next_load() - line.se_rise(d) >= se_post
        for d in set(range(4)) - set(session.domain_list()):
            assert line.capture_pulses(d) == [] and line.se_fall(d) is None

        # Overhead stays within 4 shift periods whenever the window fits in them
        if line.window <= 4 * div:
            assert line.period <= (16 + 4) * div
        checked += 1
    progress(f"DIV {div}: {checked} programs satisfy the timing rules")


@pytest.mark.parametrize("div_sel,init", [(0, 0), (1, 0), (2, 3), (0, 20)])
def test_topup_init_edges(div_sel, init):
    session = Session(mode=1, domains=0b11, init=init, pulse_count=[1, 2] + [1] * 6)
    line = timeline.LoadTimeline.for_session(Globals(div_sel=div_sel), session, REFERENCE)
    edges = line.topup_init_edges()
    assert len(edges) == (init or 8)
    assert edges[-1] == line.next_load() - line.half - 2
    assert edges == list(range(edges[0], edges[0] + len(edges)))
    assert line.window >= len(edges)
    channel = line.channel_edges()
    assert len(channel) == len(edges) + 128


def test_session_clock_edges():
    session = Session(domains=0b01, pulse_count=[3, 1] + [1] * 6, pulse_start=[2, 0] + [0] * 6)
    line = timeline.LoadTimeline.for_session(Globals(div_sel=1), session,
                                             dict(REFERENCE, MAX_CHAIN_LEN=4))
    edges = timeline.session_clock_edges(line, 3, 0)
    assert len(edges) == 4 * 4 + 3 * 3
    assert len(timeline.session_clock_edges(line, 3, 1)) == 4 * 4
    aborted = timeline.session_clock_edges(line, 3, 0, last_load=1)
    assert len(aborted) == 2 * 4 + 1 * 3
    assert len(timeline.session_clock_edges(line, 3, 0, last_load=1, last_window=True)) == 2 * 4 + 2 * 3
    se = timeline.session_se_edges(line, 3, 0)
    assert se[1][0] - se[0][0] == line.period
