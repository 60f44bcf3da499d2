# Whole-run model tests

import time

import numpy as np
import pytest

from dv.model import cut_sim, regs, ring, slow_reference
from dv.model.adapters import RefCutAdapter, SweepCutAdapter
from dv.model.build_params import REFERENCE, SMALL_BUILD
from dv.model.lbist_model import LbistModel, XInMisrError, interval_ends
from dv.model.regs import Globals, Session
from dv.model.tiny_cut import TinyCut


def progress(message):
    print(f"[test_model] {message}", flush=True)


def build(base, **changes):
    params = dict(base)
    params.update(changes)
    return params


class InvertCut:
    """Every cell captures its own inverse."""

    def capture(self, states, slots, tp_ctrl, tp_obs):
        return 1 - np.asarray(states, dtype=np.uint8)


def compare_with_reference(params, run, sessions, cut):
    """Run the model and the bit-level reference and compare every array."""
    model = LbistModel(params)
    result = model.run(run, sessions, cut, compare=False)
    for index in range(run.sessions):
        session = sessions[index]
        slices, loaded, unloads, signatures = slow_reference.session(
            params, model.chain_lengths, run, session, cut)
        trace = result.sessions[index].trace
        assert np.array_equal(trace.load_slices, np.array(slices)), "load slices differ"
        assert np.array_equal(trace.loaded_states, np.array(loaded)), "loaded states differ"
        for load in range(1, session.patterns + 1):
            assert np.array_equal(trace.unload_slices[load], np.array(unloads[load])), \
                f"unload of load {load} differs"
        assert result.sessions[index].signatures == signatures, "signatures differ"
        progress(f"session {index}: {len(signatures)} signatures match the reference")
    return model, result


# Hand-worked cases


def test_two_cell_chain_by_hand():
    params = dict(NUM_CHAINS=1, MAX_CHAIN_LEN=2, NUM_CHANNELS=1, NUM_DOMAINS=1, PRPG_WIDTH=16,
                  MISR_WIDTH=16, NUM_SESSIONS=1, NUM_SEEDS=1, GOLDEN_DEPTH=2, NUM_TP_CTRL=0,
                  NUM_TP_OBS=0)
    model = LbistModel(params)
    tap = ring.ps_taps(16, 1)[0]
    b = [(tap >> i) & 1 for i in range(16)]
    run = Globals(sessions=1, seeds=[1], goldens=[0, 0])
    session = Session(domains=1, patterns=2, checkpoint=1)
    result = model.run(run, [session], InvertCut())
    trace = result.sessions[0].trace

    # The seed 1 walks up the ring without feedback, so slice t of load j is tap bit 2j + t
    progress(f"tap 0 of width 16 is {tap:#06x}")
    assert trace.load_slices[:, :, 0].tolist() == [[b[0], b[1]], [b[2], b[3]], [b[4], b[5]]]
    assert trace.loaded_states.tolist() == [[b[1], b[0]], [b[3], b[2]], [b[5], b[4]]]

    # Unload slice 0 is cell 1, slice 1 is cell 0, and the MISR shifts without feedback
    expected = [2 * (1 - b[0]) + (1 - b[1]), 2 * (1 - b[2]) + (1 - b[3])]
    assert trace.unload_slices[1, :, 0].tolist() == [1 - b[0], 1 - b[1]]
    assert trace.unload_slices[2, :, 0].tolist() == [1 - b[2], 1 - b[3]]
    assert result.sessions[0].signatures == expected
    progress(f"signatures {expected} match the hand-worked values")

    # Golden 1 wrong: interval 1 fails on pattern 1
    run.goldens = [expected[0], expected[1] ^ 1]
    record = model.run(run, [session], InvertCut()).records[0]
    assert (record.ran, record.fail, record.fail_interval, record.fail_pattern) == (True, True, 1, 1)
    assert record.fail_signature == expected[1] and record.last_signature == expected[1]
    assert record.intervals == 2


def test_padding_of_short_chains():
    params = build(SMALL_BUILD, NUM_CHAINS=4, MAX_CHAIN_LEN=8,
                   chain_lengths=[8, 2, 5, 7], chain_domains=[0, 1, 0, 1])
    model = LbistModel(params)
    run = Globals(sessions=1, seeds=[0xDEADBEEF])
    session = Session(domains=3, patterns=5, fill=1)
    result = model.run(run, [session], InvertCut(), compare=False)
    trace = result.sessions[0].trace
    for c, length in enumerate(params["chain_lengths"]):
        for load in range(1, 6):
            pad = trace.unload_slices[load, length:, c]
            assert np.array_equal(pad, trace.load_slices[load, :8 - length, c]), \
                f"chain {c} load {load} padding is not the load in progress"
    progress("padding of every short chain is the head of the load in progress")

    # A short chain keeps only the last slices of its load
    offsets = model.offsets
    for c, length in enumerate(params["chain_lengths"]):
        cells = trace.loaded_states[:, offsets[c]:offsets[c] + length]
        assert np.array_equal(cells, trace.load_slices[:, 8 - 1 - np.arange(length), c])


# Independent reference


@pytest.mark.parametrize("case", ["unequal", "fill", "reseed_at_checkpoint", "two_sessions",
                                  "wide"])
def test_model_against_bit_level_reference(case):
    rng = np.random.default_rng(7)
    if case == "wide":
        params = build(SMALL_BUILD, NUM_CHAINS=70, MAX_CHAIN_LEN=6, PRPG_WIDTH=64, MISR_WIDTH=16,
                       NUM_DOMAINS=3)
    else:
        params = build(SMALL_BUILD, NUM_CHAINS=20, MAX_CHAIN_LEN=9, NUM_DOMAINS=3, MISR_WIDTH=16,
                       PRPG_WIDTH=17)
    C, L = params["NUM_CHAINS"], params["MAX_CHAIN_LEN"]
    lengths = [L] + [int(v) for v in rng.integers(2, L + 1, C - 1)]
    domains = [int(v) for v in rng.integers(0, 3, C)]
    params.update(chain_lengths=lengths, chain_domains=domains)
    cut = TinyCut(lengths, domains, num_tp_ctrl=4)
    seeds = [int(v) for v in rng.integers(1, 1 << 16, 8)]
    run = Globals(sessions=1, seeds=seeds, static_mask=0b100100)
    first = Session(domains=0b101, patterns=7, checkpoint=3, pulse_count=[2, 1, 3] + [1] * 5,
                    pulse_start=[1, 0, 2] + [0] * 5, tp_ctrl=0b0101)
    if case == "fill":
        first.fill = 2
    if case == "reseed_at_checkpoint":
        first.reseed, first.checkpoint, first.fill, first.seed_base = 3, 3, 1, 2
    sessions = [first]
    if case == "two_sessions":
        run.sessions = 2
        sessions.append(Session(domains=0b010, patterns=4, reseed=2, fill=4, seed_base=3,
                                golden_base=3, pulse_count=[1, 4] + [1] * 6))
    progress(f"{case}: {C} chains of up to {L} cells")
    compare_with_reference(params, run, sessions, cut)


def test_model_with_sweep_cut():
    sweep = cut_sim.SweepCutModel(num_chains=8, max_chain_len=12, num_domains=2, num_tp_ctrl=16,
                                  num_tp_obs=16, unequal=1, x_cell=1)
    cut = SweepCutAdapter(sweep, x_src=None)
    params = build(SMALL_BUILD, NUM_CHAINS=8, MAX_CHAIN_LEN=12, **cut.model_params())
    chain_of_x = int(sweep.cell_chain[sweep.x_index])
    run = Globals(sessions=1, seeds=[0x1234567, 0x89ABCDE], static_mask=1 << chain_of_x)
    session = Session(domains=3, patterns=6, reseed=3, checkpoint=2, tp_ctrl=0x00F0,
                      pulse_count=[2, 2] + [1] * 6, pulse_start=[0, 1] + [0] * 6)
    progress(f"sweep CUT with its X cell in chain {chain_of_x}, masked")
    compare_with_reference(params, run, [session], cut)

    # Without the static mask the X reaches the MISR
    run.static_mask = 0
    with pytest.raises(XInMisrError):
        LbistModel(params).run(run, [session], cut, compare=False)
    progress("unmasked X cell raises")


class ReplayCut:
    """Answers from the patterns that another CUT has already captured."""

    def __init__(self, cut):
        self.cut = cut
        self.seen = {}

    def capture(self, states, slots, tp_ctrl, tp_obs):
        rows = []
        for row in np.asarray(states, dtype=np.uint8):
            key = row.tobytes()
            if key not in self.seen:
                self.seen[key] = self.cut.capture(row[np.newaxis], slots, tp_ctrl, tp_obs)[0]
            rows.append(self.seen[key])
        return np.array(rows, dtype=np.uint8)


def test_model_with_reference_cut():
    progress("building the reference CUT simulation (netlist cached in the build folder)")
    start = time.perf_counter()
    cut = RefCutAdapter(batch=8)
    progress(f"reference CUT ready in {time.perf_counter() - start:.1f} s, X chains {cut.x_chains()}")
    params = build(REFERENCE, **cut.model_params())
    replay = ReplayCut(cut)
    run = Globals(sessions=1, seeds=[0x9E3779B9], static_mask=cut.static_mask())
    session = Session(domains=0b0111, patterns=2, pulse_count=[2, 2, 2] + [1] * 5,
                      pulse_start=[0, 1, 2] + [0] * 5, tp_ctrl=0xA5A5, tp_obs=0x0FF0)
    compare_with_reference(params, run, [session], replay)

    # The X cells of the map reach the MISR unless their chains are masked
    run.static_mask = 0
    with pytest.raises(XInMisrError) as error:
        LbistModel(params).run(run, [session], replay, compare=False)
    assert error.value.chain in cut.x_chains()
    progress(f"unmasked: {error.value}")


# X handling


def test_x_is_flagged_and_masked():
    params = build(SMALL_BUILD, NUM_CHAINS=6, MAX_CHAIN_LEN=10,
                   chain_lengths=[10, 10, 4, 10, 7, 10], chain_domains=[0, 1, 0, 1, 0, 1])
    x_cell = 10 + 10 + 2
    cut = TinyCut(params["chain_lengths"], params["chain_domains"], x_cells=[x_cell])
    run = Globals(sessions=1, seeds=[0xACE1])
    session = Session(domains=1, patterns=3)
    model = LbistModel(params)
    with pytest.raises(XInMisrError) as error:
        model.run(run, [session], cut, compare=False)
    assert (error.value.chain, error.value.cell, error.value.load) == (2, 2, 1)
    progress(f"raised: {error.value}")

    # Mask chain 2: the run completes
    run.static_mask = 1 << 2
    model.run(run, [session], cut, compare=False)

    # Every chain masked: the MISR sees only zeros
    run.static_mask = (1 << 6) - 1
    assert model.signatures(run, [session], cut) == [[0]]
    progress("all chains masked gives a zero signature")


def test_domain_left_out_of_capture():
    params = build(SMALL_BUILD, NUM_CHAINS=4, MAX_CHAIN_LEN=6, NUM_DOMAINS=3,
                   chain_lengths=[6] * 4, chain_domains=[0, 1, 2, 1])
    cut = TinyCut(params["chain_lengths"], params["chain_domains"])
    run = Globals(sessions=1, seeds=[0x5A5A5A5A])
    session = Session(domains=0b101, patterns=2, pulse_count=[2, 4, 1] + [1] * 5,
                      pulse_start=[0, 0, 3] + [0] * 5)
    result = LbistModel(params).run(run, [session], cut, compare=False)
    shape, slots, _, _ = cut.calls[0]
    assert slots == [{0}, {0}, set(), {2}]
    trace = result.sessions[0].trace

    # Chains of domain 1 return what was loaded into them
    for c in (1, 3):
        cells = slice(6 * c, 6 * c + 6)
        assert np.array_equal(trace.captured[:, cells], trace.loaded_states[:2, cells])
    progress("domain 1 is never pulsed and its chains return their load")


# Results, check and abort


def small_run(patterns=24, checkpoint=5, sessions=2):
    params = build(SMALL_BUILD, NUM_CHAINS=8, MAX_CHAIN_LEN=16,
                   chain_lengths=[16, 15, 9, 16, 3, 16, 12, 16], chain_domains=[0, 1] * 4)
    cut = TinyCut(params["chain_lengths"], params["chain_domains"])
    run = Globals(sessions=sessions, seeds=[0x1111, 0x2222, 0x3333, 0x4444, 0x5555])
    session_list = [Session(domains=3, patterns=patterns, checkpoint=checkpoint, reseed=8),
                    Session(domains=1, patterns=10, seed_base=3, golden_base=10, fill=3)]
    model = LbistModel(params)
    run.goldens = model.goldens_for(run, session_list, cut)
    return model, run, session_list, cut


def test_passing_and_failing_runs():
    model, run, sessions, cut = small_run()
    result = model.run(run, sessions, cut, keep_trace=False)
    assert result.sticky == regs.STICKY_DONE
    assert [r.ran for r in result.records] == [True, True, False, False]
    assert [r.intervals for r in result.records] == [5, 1, 0, 0]
    assert result.records[0].last_signature == result.sessions[0].signatures[-1]
    progress("run with model goldens passes")

    # Corrupt golden 3 of session 0 (patterns 15 to 19)
    run.goldens[3] ^= 1 << 7
    result = model.run(run, sessions, cut, keep_trace=False)
    record = result.records[0]
    assert result.sticky == regs.STICKY_DONE | regs.STICKY_FAIL
    assert (record.fail, record.fail_interval, record.fail_pattern) == (True, 3, 19)
    assert record.fail_signature == result.sessions[0].signatures[3]
    assert not result.records[1].fail
    words = record.words()
    assert regs.ResultRecord.from_words(words) == record
    progress(f"failing interval 3 reported, record words {[hex(w) for w in words]}")

    # A later failure leaves the first one in the record
    run.goldens[4] ^= 1
    record = model.run(run, sessions, cut, keep_trace=False).records[0]
    assert (record.fail_interval, record.fail_pattern) == (3, 19)
    assert record.last_signature == model.signatures(run, sessions, cut)[0][4]
    assert record.intervals == 5


def test_interval_split():
    assert interval_ends(10, 0) == [10]
    assert interval_ends(10, 3) == [3, 6, 9, 10]
    assert interval_ends(9, 3) == [3, 6, 9]
    assert interval_ends(2, 5) == [2]


def test_configuration_error_keeps_records():
    model, run, sessions, cut = small_run()
    first = model.run(run, sessions, cut, keep_trace=False)
    sessions[1].patterns = 0
    result = model.run(run, sessions, cut, prior=first)
    assert result.sticky == regs.STICKY_DONE | regs.STICKY_CONFIG_ERROR
    assert (result.error_code, result.error_session) == (6, 1)
    assert result.records == first.records and not result.entered_test_mode
    assert result.error_info == 6 | 1 << 8
    progress("configuration error 6 in session 1, records of the earlier run kept")


@pytest.mark.parametrize("last_load,source", [(-1, "key"), (0, "key"), (12, "tap"),
                                              (15, "timeout"), (24, "key")])
def test_abort_partial_result(last_load, source):
    model, run, sessions, cut = small_run()
    full = model.run(run, sessions, cut, keep_trace=False)
    result = model.abort_result(run, sessions, cut, 0, last_load, source)
    record = result.records[0]
    closed = [end for end in interval_ends(24, 5) if end <= last_load]
    filler = last_load == sessions[0].patterns
    assert record.aborted != filler and record.ran == filler
    assert record.intervals == len(closed)
    assert result.sessions[0].signatures == full.sessions[0].signatures[:len(closed)]
    if closed:
        assert record.last_signature == full.sessions[0].signatures[len(closed) - 1]
    assert result.records[1] == regs.ResultRecord()
    sticky_bit = regs.STICKY_TIMEOUT if source == "timeout" else regs.STICKY_ABORTED
    assert result.sticky == regs.STICKY_DONE | sticky_bit
    assert result.abort_source == {"key": 1, "tap": 2, "timeout": 3}[source]
    progress(f"abort after load {last_load} ({source}): {record.intervals} intervals")


def test_abort_in_second_session_and_during_check():
    model, run, sessions, cut = small_run()
    result = model.abort_result(run, sessions, cut, 1, 4)
    assert result.records[0].ran and not result.records[0].aborted
    assert result.records[1].aborted and result.records[1].intervals == 0
    check = model.abort_during_check()
    assert check.sticky == regs.STICKY_DONE | regs.STICKY_ABORTED and not check.entered_test_mode


def test_register_round_trip_of_a_session():
    model, run, sessions, cut = small_run()
    params = model.params
    for index, session in enumerate(sessions):
        writes = dict(regs.session_writes(session, index, params))
        base = regs.SESSION_BASE + regs.SESSION_STRIDE * index
        words = {address - base: value for address, value in writes.items()
                 if base <= address < base + regs.SESSION_STRIDE}
        decoded = Session.from_words(words, tp_ctrl=session.tp_ctrl, tp_obs=session.tp_obs)
        assert decoded.words(params) == session.words(params)
        assert decoded.patterns == session.patterns and decoded.seed_base == session.seed_base


# Speed


def test_small_build_speed():
    params = build(SMALL_BUILD, chain_domains=[c % 2 for c in range(32)])
    cut = TinyCut([256] * 32, params["chain_domains"])
    run = Globals(sessions=1, seeds=list(range(1, 9)))
    session = Session(domains=3, patterns=64, checkpoint=16, reseed=16, fill=2)
    model = LbistModel(params)
    start = time.perf_counter()
    model.signatures(run, [session], cut)
    elapsed = time.perf_counter() - start
    progress(f"small build, 64 patterns: {elapsed:.3f} s")
    assert elapsed < 1.0


def test_reference_configuration_speed():
    rng = np.random.default_rng(3)
    lengths = [128] + [int(v) for v in rng.integers(64, 129, 63)]
    domains = [c % 3 for c in range(64)]
    params = build(REFERENCE, chain_lengths=lengths, chain_domains=domains)
    cut = TinyCut(lengths, domains)
    run = Globals(sessions=1, seeds=[int(v) for v in rng.integers(1, 1 << 32, 8)])
    session = Session(domains=7, patterns=8192, checkpoint=1024, reseed=1024, fill=3,
                      pulse_count=[2, 2, 2] + [1] * 5, pulse_start=[0, 1, 2] + [0] * 5)
    model = LbistModel(params)
    start = time.perf_counter()
    signatures = model.signatures(run, [session], cut)
    elapsed = time.perf_counter() - start
    progress(f"reference configuration, 8192 patterns: {elapsed:.1f} s")
    assert len(signatures[0]) == 8
    assert elapsed < 60.0
