# Diagnostic re-run model tests

import numpy as np
import pytest

from dv.model import config_check, cut_sim, regs, ring, slow_reference, timeline
from dv.model.adapters import SweepCutAdapter
from dv.model.lbist_model import LbistModel
from dv.model.regs import Globals, Session
from dv.model.tiny_cut import TinyCut

X = 2


def progress(message):
    print(f"[test_rerun] {message}", flush=True)


class FixedCut:
    """Returns the same captured cells for every pattern."""

    def __init__(self, cells):
        self.cells = np.asarray(cells, dtype=np.uint8)

    def capture(self, states, slots, tp_ctrl, tp_obs):
        return np.broadcast_to(self.cells, np.asarray(states).shape).copy()


def params(**changes):
    values = dict(NUM_CHAINS=3, MAX_CHAIN_LEN=3, NUM_CHANNELS=2, NUM_DOMAINS=1, PRPG_WIDTH=16,
                  MISR_WIDTH=16, NUM_SESSIONS=2, NUM_SEEDS=4, GOLDEN_DEPTH=4, NUM_TP_CTRL=0,
                  NUM_TP_OBS=0)
    values.update(changes)
    return values


# Hand-worked raw streams


def test_raw_stream_by_hand():
    # Chains of 3, 2 and 3 cells, two channels: group 0 is chains 0 and 2, group 1 chain 1
    p = params(chain_lengths=[3, 2, 3], chain_domains=[0, 0, 0])
    model = LbistModel(p)
    cells = [1, 0, 0,  1, 1,  X, 1, 1]
    cut = FixedCut(cells)
    run = Globals(sessions=2, seeds=[0x1234], static_mask=0b100)
    target = Session(domains=1, patterns=1)
    rerun = Session(mode=regs.MODE_RERUN, diag_session=0, diag_interval=0,
                    channel_words=[[0b10, 0b00, 0b10, 0b10, 0b00, 0b10, 0b00, 0b10]])
    result = model.run(run, [target, rerun], cut, compare=False)
    trace = result.sessions[1].trace
    assert model.raw_length == 2 * (3 + 1)

    # Chain 0 tail first, a hop zero, chain 2 tail first with its X, the channel register's zero
    assert trace.raw_streams[0, 0].tolist() == [0, 0, 1, 0, 1, 1, X, 0]

    # Chain 1 tail first, the channel register's zero, then chan_in[1] in sampling order
    assert trace.raw_streams[0, 1].tolist() == [1, 1, 0, 1, 0, 1, 1, 0]
    assert model.raw_source(0, 4) == ("cell", 2, 2)
    assert model.raw_source(0, 3) == ("hop",)
    assert model.raw_source(1, 3) == ("chan_in", 0)
    assert model.raw_groups() == [[0, 2], [1]]
    progress("three chains on two channels worked by hand")


def test_channels_without_a_group():
    p = params(NUM_CHAINS=2, NUM_CHANNELS=4, MAX_CHAIN_LEN=2, chain_lengths=[2, 2],
               chain_domains=[0, 0])
    model = LbistModel(p)
    assert model.raw_length == 3
    cut = FixedCut([1, 0, 0, 1])
    run = Globals(sessions=1, seeds=[0x7])
    sessions = [Session(mode=regs.MODE_RERUN, diag_session=1, channel_words=[[0xF] * 3]),
                Session(domains=1, patterns=1)]
    trace = model.run(run, sessions, cut).sessions[0].trace
    assert trace.raw_streams[0].tolist() == [[0, 1, 0], [1, 0, 0], [0, 0, 0], [0, 0, 0]]
    assert model.raw_source(3, 0) == ("none",)
    progress("channels 2 and 3 have no group and stay low")


def test_single_chain_of_two_cells():
    p = params(NUM_CHAINS=1, NUM_CHANNELS=1, MAX_CHAIN_LEN=2, NUM_SESSIONS=1,
               chain_lengths=[2], chain_domains=[0])
    model = LbistModel(p)
    cut = FixedCut([0, 1])
    run = Globals(sessions=1, seeds=[0x3])
    target = Session(domains=1, patterns=2)
    outcome = model.simulate_rerun(1, run, Session(mode=regs.MODE_RERUN),
                                   [target], cut)
    assert outcome.trace.raw_streams.tolist() == [[[1, 0, 0]], [[1, 0, 0]]]
    assert outcome.trace.patterns == [0, 1]
    progress("one chain of two cells: cell 1, cell 0, the channel zero")


# Against the bit-level reference


def sweep_cut(p, unequal=1, x_cell=0, fault_cell=-1):
    model = cut_sim.SweepCutModel(p["NUM_CHAINS"], p["MAX_CHAIN_LEN"], p["NUM_DOMAINS"],
                                  p["NUM_TP_CTRL"], p["NUM_TP_OBS"], unequal, x_cell,
                                  fault_cell, 1)
    return SweepCutAdapter(model, x_src=None)


CASES = {
    # name: parameters, target session, intervals to re-run
    "reseed inside the interval": (
        params(NUM_CHAINS=5, MAX_CHAIN_LEN=6, NUM_CHANNELS=2, NUM_DOMAINS=2, NUM_TP_CTRL=2),
        dict(domains=0b11, patterns=9, reseed=3, checkpoint=4, fill=2, tp_ctrl=1,
             pulse_count=[2, 1] + [1] * 6, pulse_start=[0, 1] + [0] * 6),
        [0, 1, 2]),
    "interval on a reseed": (
        params(NUM_CHAINS=4, MAX_CHAIN_LEN=5, NUM_CHANNELS=3, NUM_DOMAINS=1, NUM_SEEDS=8),
        dict(domains=1, patterns=12, reseed=2, checkpoint=4, fill=4, seed_base=1),
        [1, 2]),
    "more channels than chains": (
        params(NUM_CHAINS=2, MAX_CHAIN_LEN=4, NUM_CHANNELS=5),
        dict(domains=1, patterns=5, reseed=0, checkpoint=2, fill=3),
        [0, 2]),
    "one interval": (
        params(NUM_CHAINS=7, MAX_CHAIN_LEN=3, NUM_CHANNELS=3, PRPG_WIDTH=20),
        dict(domains=1, patterns=4, reseed=3, checkpoint=0, fill=1),
        [0]),
}


@pytest.mark.parametrize("name", list(CASES))
def test_rerun_against_bit_level_reference(name):
    p, fields, intervals = CASES[name]
    cut = sweep_cut(p)
    p = dict(p, **cut.model_params())
    model = LbistModel(p)
    rng = np.random.default_rng(len(name))
    run = Globals(sessions=2, seeds=[int(v) | 1 for v in rng.integers(1, 1 << 16, 8)],
                  static_mask=0b1)
    target = Session(**fields)
    for interval in intervals:
        chan_in = [[int(v) for v in rng.integers(0, 1 << p["NUM_CHANNELS"], model.raw_length)]
                   for _ in range(target.checkpoint or target.patterns)]
        rerun = Session(mode=regs.MODE_RERUN, diag_session=0, diag_interval=interval,
                        channel_words=chan_in)
        result = model.run(run, [target, rerun], cut, compare=False)
        original = result.sessions[0].trace
        trace = result.sessions[1].trace
        first, slices, loaded, streams = slow_reference.rerun(
            p, list(model.chain_lengths), run, target, interval, cut, chan_in)
        assert trace.first_pattern == first
        assert np.array_equal(trace.load_slices, np.array(slices))
        assert np.array_equal(trace.loaded_states, np.array(loaded))
        assert np.array_equal(trace.raw_streams, np.array(streams))

        # Compare with the original run of the target session
        rows = slice(first, first + len(slices))
        assert np.array_equal(trace.load_slices, original.load_slices[rows])
        assert np.array_equal(trace.captured, original.captured[rows])
        assert np.array_equal(trace.ring_states, original.ring_states[rows])
        assert result.records[1] == regs.ResultRecord(ran=True)
        progress(f"{name}: interval {interval}, patterns {trace.patterns}, "
                 f"{trace.raw_streams.size} raw bits match the reference")


def test_fast_forward_states():
    # Slice 0 of load p0 comes from seed B + p0 // R stepped (p0 mod R) * L times
    p = params(NUM_CHAINS=4, MAX_CHAIN_LEN=7, NUM_SEEDS=8)
    model = LbistModel(p)
    W, L = p["PRPG_WIDTH"], p["MAX_CHAIN_LEN"]
    poly = ring.poly_mask(W)
    run = Globals(sessions=1, seeds=[0x1111 * (k + 1) for k in range(8)])
    for reseed, checkpoint, interval in ((3, 2, 2), (3, 3, 1), (0, 5, 1), (4, 6, 1)):
        target = Session(domains=1, patterns=12, reseed=reseed, checkpoint=checkpoint,
                         seed_base=2, fill=3)
        first, _ = config_check.rerun_patterns(target, interval)
        seed = run.seeds[2 + (first // reseed if reseed else 0)]
        steps = timeline.fast_forward_steps(target, first, L)
        state = seed
        toggle = ring.toggle_seed(seed, W)
        for _ in range(steps):
            state = ring.step(state, W, poly)
            toggle = ring.step(toggle, W, poly)
        outcome = model.simulate_rerun(0, run, Session(mode=regs.MODE_RERUN, diag_session=1,
                                                       diag_interval=interval),
                                       [None, target], TinyCut([7] * 4, [0] * 4))
        assert int(outcome.trace.ring_states[0, 0]) == state
        assert int(outcome.trace.toggle_states[0, 0]) == toggle
        assert timeline.fast_forward_limit(target, first, L) == first + steps + 64
        progress(f"R {reseed}, K {checkpoint}, interval {interval}: p0 {first}, "
                 f"{steps} fast-forward steps")


def test_planted_fault_shows_in_its_cell_only():
    p = params(NUM_CHAINS=6, MAX_CHAIN_LEN=8, NUM_CHANNELS=4, NUM_DOMAINS=2)
    free = sweep_cut(p)
    faulty = sweep_cut(p, fault_cell=13)
    p = dict(p, **free.model_params())
    model = LbistModel(p)
    run = Globals(sessions=2, seeds=[0xACE1, 0x1D0F, 0x3, 0x5])
    target = Session(domains=0b11, patterns=16, reseed=5, checkpoint=4)
    one = Globals(**{**vars(run), "sessions": 1})
    run.goldens = one.goldens = model.goldens_for(one, [target], free)
    failing = model.run(one, [target], faulty)
    assert failing.records[0].fail
    interval = failing.records[0].fail_interval
    assert failing.records[0].fail_pattern == min(4 * interval + 4, 16) - 1
    rerun = Session(mode=regs.MODE_RERUN, diag_session=0, diag_interval=interval)
    expected = model.run(run, [target, rerun], free).sessions[1].trace.raw_streams
    observed = model.run(run, [target, rerun], faulty, compare=False).sessions[1].trace.raw_streams
    cells = set()
    for pattern, group, bit in np.argwhere(expected != observed):
        source = model.raw_source(int(group), int(bit))
        cells.add(source)
    chain = int(np.searchsorted(model.offsets, 13, side="right") - 1)
    assert cells == {("cell", chain, 13 - int(model.offsets[chain]))}
    progress(f"interval {interval} fails first, the raw streams name only {sorted(cells)}")


def test_x_cell_takes_every_pulse_value():
    model = cut_sim.SweepCutModel(2, 3, 1, 0, 0, 0, 1)
    zeros = np.zeros((2, model.num_cells), dtype=np.uint8)
    schedule = [{0}, {0}]

    # Expect the X source of both pulses in the X cell and nothing elsewhere
    captured = model.capture(zeros, schedule, x_src=np.array([[1, 0], [1, 1]]))
    assert list(captured[:, model.x_index]) == [1, 0]
    assert not np.delete(captured, model.x_index, axis=1).any()

    # Check that equal slot values match one value per pattern, and X without values
    same = model.capture(zeros, schedule, x_src=np.array([[1, 1], [0, 0]]))
    assert np.array_equal(same, model.capture(zeros, schedule, x_src=np.array([1, 0])))
    unknown = model.capture(zeros, schedule)
    assert list(unknown[:, model.x_index]) == [X, X]
    with pytest.raises(ValueError):
        model.capture(zeros, schedule, x_src=np.zeros((2, 3), dtype=int))
    progress("the X cell takes the XOR of the X source at each of its pulses")


def test_rerun_records_and_sticky():
    p = params(NUM_CHAINS=4, MAX_CHAIN_LEN=4, NUM_SESSIONS=3)
    model = LbistModel(p)
    cut = TinyCut([4] * 4, [0] * 4)
    run = Globals(sessions=3, seeds=[0x99, 0x77, 0x55, 0x33])
    target = Session(domains=1, patterns=6, reseed=2, checkpoint=4)
    rerun = Session(mode=regs.MODE_RERUN, diag_session=1, diag_interval=1)
    sessions = [rerun, target, rerun]
    run.goldens = [0] * 4
    result = model.run(run, sessions, cut)
    assert result.records[0] == regs.ResultRecord(ran=True)
    assert result.records[2] == regs.ResultRecord(ran=True)
    assert result.records[1].fail
    assert result.sticky == regs.STICKY_DONE | regs.STICKY_FAIL
    assert result.sessions[0].trace.patterns == [4, 5]
    assert model.signatures(run, sessions, cut)[0] == []

    # A re-run alone never fails
    alone = model.run(Globals(**{**vars(run), "sessions": 1}), sessions, cut)
    assert alone.sticky == regs.STICKY_DONE
    progress("re-runs before and after the target: ran only, no fail")


def test_rerun_abort():
    p = params(NUM_CHAINS=4, MAX_CHAIN_LEN=4)
    model = LbistModel(p)
    cut = TinyCut([4] * 4, [0] * 4)
    run = Globals(sessions=2, seeds=[0x99, 0x77])
    sessions = [Session(domains=1, patterns=6, checkpoint=3),
                Session(mode=regs.MODE_RERUN, diag_session=0, diag_interval=1)]
    for last, record in ((-1, regs.ResultRecord(aborted=True)),
                         (0, regs.ResultRecord(aborted=True)),
                         (2, regs.ResultRecord(ran=True))):
        result = model.run(run, sessions, cut, abort=(1, last, "tap"), compare=False)
        assert result.records[1] == record
        assert result.sticky == regs.STICKY_DONE | regs.STICKY_ABORTED
        assert result.sessions[1].loads_run == last + 1
        assert result.sessions[1].trace.raw_streams.shape[0] == last + 1
    progress("aborts after no pattern, after the first and after the last")


def test_rerun_timeline_by_hand():
    # L 4, DIV 4, SE_PRE 2, SE_POST 1, one domain of two pulses, 5 chains on 2 channels
    p = params(NUM_CHAINS=5, MAX_CHAIN_LEN=4)
    run = Globals(div_sel=1, se_pre=2, se_post=1)
    target = Session(domains=1, patterns=3, pulse_count=[2] + [1] * 7)
    line = timeline.RerunTimeline.for_rerun(run, target, p)
    assert line.raw_length == 15
    assert line.window == 2 + 2 + 2
    assert line.w0 == 16
    assert line.capture_pulses(0) == [18, 19]
    assert line.raw_pulse(0) == 22 and line.raw_edge(0) == 20
    assert line.chan_in_edges()[:2] == [21, 25]
    assert line.next_load() == 22 + 15 * 4 == line.period
    edges = timeline.rerun_clock_edges(line, 2, 0)
    assert edges[:6] == [0, 4, 8, 12, 18, 19] and edges[6] == 22
    assert len(edges) == 2 * (4 + 2 + 15) and edges[21] == line.period
    stopped = timeline.rerun_clock_edges(line, 2, 0, last_load=1, captured_last=False)
    assert len(stopped) == (4 + 2 + 15) + 4
