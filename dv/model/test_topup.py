# Top-up session tests

import numpy as np
import pytest

from dv.model import config_check, regs, ring, slow_reference, solver, timeline
from dv.model.build_params import REFERENCE
from dv.model.lbist_model import LbistModel, XInMisrError
from dv.model.regs import Globals, Session
from dv.model.tiny_cut import TinyCut

X = 2
TOPUP_MODES = (regs.MODE_BIST, regs.MODE_TOPUP)
ONE_CHAIN = dict(NUM_CHAINS=1, MAX_CHAIN_LEN=2, NUM_CHANNELS=1, NUM_DOMAINS=1, PRPG_WIDTH=16,
                 MISR_WIDTH=16, NUM_SESSIONS=1, NUM_SEEDS=1, GOLDEN_DEPTH=2, NUM_TP_CTRL=0,
                 NUM_TP_OBS=0)


def progress(message):
    print(f"[test_topup] {message}", flush=True)


class InvertCut:
    def capture(self, states, slots, tp_ctrl, tp_obs):
        return 1 - np.asarray(states, dtype=np.uint8)


def bit(value, index):
    return (value >> index) & 1


# Hand-worked decompressor


def test_one_chain_by_hand():
    """One channel into stage 8 of a 16-bit ring, INIT 2 and two slices.

    Without feedback, S(0) = w0 << 9 ^ w1 << 8, S(1) = w0 << 10 ^ w1 << 9 ^ w2 << 8 and
    the mask seed is w0 << 11 ^ w1 << 10 ^ w2 << 9 ^ w3 << 8.
    """
    assert ring.injection_stage(0, 1, 16) == 8
    tap = ring.ps_taps(16, 1)[0]
    model = LbistModel(ONE_CHAIN, modes=TOPUP_MODES)
    words = [[1, 0, 1, 1], [0, 1, 1, 0], [1, 1, 0, 1]]
    session = Session(mode=regs.MODE_TOPUP, domains=1, patterns=2, init=2, checkpoint=1,
                      channel_words=words, fill=3, reseed=1)
    result = model.run(Globals(sessions=1), [session], InvertCut(), compare=False)
    trace = result.sessions[0].trace
    for j, (w0, w1, w2, w3) in enumerate(words):
        slice0 = w0 & bit(tap, 9) ^ w1 & bit(tap, 8)
        slice1 = w0 & bit(tap, 10) ^ w1 & bit(tap, 9) ^ w2 & bit(tap, 8)
        assert trace.ring_states[j].tolist() == [w0 << 9 ^ w1 << 8, w0 << 10 ^ w1 << 9 ^ w2 << 8]
        assert trace.load_slices[j, :, 0].tolist() == [slice0, slice1], f"load {j}"
        if j < 2:
            assert trace.mask_seeds[j + 1] == w0 << 11 ^ w1 << 10 ^ w2 << 9 ^ w3 << 8
    assert trace.mask_seeds[0] == 0
    progress(f"tap {tap:#06x}: slices {trace.load_slices[:, :, 0].tolist()}, fill ignored")

    # Sign the inverted cells, cell 1 holding slice 0 of the load before
    signatures = []
    for j in (1, 2):
        w0, w1, w2, _ = words[j - 1]
        in0 = 1 - (w0 & bit(tap, 9) ^ w1 & bit(tap, 8))
        in1 = 1 - (w0 & bit(tap, 10) ^ w1 & bit(tap, 9) ^ w2 & bit(tap, 8))
        signatures.append(in0 << 1 ^ in1)
    assert result.sessions[0].signatures == signatures


def test_missing_words_and_wrong_counts():
    model = LbistModel(ONE_CHAIN, modes=TOPUP_MODES)
    session = Session(mode=regs.MODE_TOPUP, domains=1, patterns=2, init=2,
                      channel_words=[[1, 1, 1, 1]])
    trace = model.run(Globals(sessions=1), [session], InvertCut(), compare=False).sessions[0].trace
    assert trace.ring_states[1:].tolist() == [[0, 0], [0, 0]]
    session.channel_words = [[1, 1, 1]]
    with pytest.raises(ValueError, match="takes 4 channel words"):
        model.run(Globals(sessions=1), [session], InvertCut(), compare=False)


# Bit-level reference


@pytest.mark.parametrize("channels,init,dynamic,div_sel", [(3, 0, 1, 0), (4, 2, 1, 0), (1, 5, 0, 0),
                                                           (1, 0, 1, 0), (1, 0, 1, 2)])
def test_topup_against_bit_level_reference(channels, init, dynamic, div_sel):
    rng = np.random.default_rng(channels * 10 + init + 100 * div_sel)
    params = dict(REFERENCE, NUM_CHAINS=18, MAX_CHAIN_LEN=10, PRPG_WIDTH=21, MISR_WIDTH=16,
                  NUM_CHANNELS=channels, NUM_DOMAINS=2)
    C, L = params["NUM_CHAINS"], params["MAX_CHAIN_LEN"]
    lengths = [L] + [int(v) for v in rng.integers(2, L + 1, C - 1)]
    domains = [c % 2 for c in range(C)]
    params.update(chain_lengths=lengths, chain_domains=domains)
    offsets = np.concatenate([[0], np.cumsum(lengths)[:-1]])
    x_cells = [int(offsets[2] + lengths[2] - 1), int(offsets[7])] if dynamic else []
    cut = TinyCut(lengths, domains, x_cells=x_cells)
    topup = solver.TopUpSolver(params, init, regs.DIV_VALUES[div_sel])
    patterns = 5
    positions = [(2, 0), (7, lengths[7] - 1)]
    listed = [0]
    words = []
    care_bits = min(12, topup.variables // 4)
    while len(words) < patterns + 1:
        cube = [(int(c), int(rng.integers(0, lengths[c])), int(rng.integers(0, 2)))
                for c in rng.integers(0, C, care_bits)]
        cube = list({(c, cell): (c, cell, v) for c, cell, v in cube}.values())
        masks = positions if dynamic else []
        try:
            words.append(topup.solve(care_cells=cube, x_cells=masks, xslices=listed,
                                     rng=rng).words)
        except solver.Unsolvable:
            progress(f"cube of {len(cube)} care bits refused, drawing another")
    session = Session(mode=regs.MODE_TOPUP, domains=0b11, patterns=patterns, init=init,
                      checkpoint=2, dynamic_masking=dynamic, xslices=listed, channel_words=words,
                      pulse_count=[1] * 8, pulse_start=[1, 0] + [0] * 6)
    run = Globals(sessions=1, static_mask=0b1000, div_sel=div_sel)
    model = LbistModel(params, modes=TOPUP_MODES)
    result = model.run(run, [session], cut, compare=False)
    trace = result.sessions[0].trace
    masks = []
    slices, loaded, unloads, signatures = slow_reference.session(
        params, model.chain_lengths, run, session, cut, masks=masks)
    assert np.array_equal(trace.load_slices, np.array(slices))
    assert np.array_equal(trace.loaded_states, np.array(loaded))
    for load in range(1, patterns + 1):
        assert np.array_equal(trace.unload_slices[load], np.array(unloads[load]))
        assert np.array_equal(trace.unload_masks[load].astype(int), np.array(masks[load]))
    assert result.sessions[0].signatures == signatures
    masked = int(trace.unload_masks[1:].sum()) - patterns * L
    progress(f"{channels} channels, DIV {run.div}, INIT {topup.init}, dynamic {dynamic}: {masked} dynamic "
             f"mask bits, {len(signatures)} signatures match the reference")

    # Expect the top-bit enable to mask slices outside the list
    if dynamic:
        unlisted = trace.unload_masks[1:, 1:, :].copy()
        unlisted[:, :, 3] = False
        assert unlisted.any(), "no slice outside the list was masked"


def test_topup_x_without_mask_equations():
    params = dict(REFERENCE, NUM_CHAINS=8, MAX_CHAIN_LEN=6, PRPG_WIDTH=16, NUM_CHANNELS=2,
                  NUM_DOMAINS=1)
    cut = TinyCut([6] * 8, [0] * 8, x_cells=[6 * 3 + 5])
    model = LbistModel(params, modes=TOPUP_MODES)
    session = Session(mode=regs.MODE_TOPUP, domains=1, patterns=3, dynamic_masking=1, xslices=[0],
                      channel_words=[[0] * 14] * 4)
    with pytest.raises(XInMisrError) as error:
        model.run(Globals(sessions=1), [session], cut, compare=False)
    assert (error.value.chain, error.value.slice_index) == (3, 0)
    words = [solver.TopUpSolver(params).solve(x_cells=[(3, 0)], xslices=[0]).words] * 4
    session.channel_words = words
    model.run(Globals(sessions=1), [session], cut, compare=False)
    progress("a zero mask seed leaves the X, solved words mask it")


# Timeline and configuration check


@pytest.mark.parametrize("div_sel", [0, 1, 2])
def test_topup_channel_timeline(div_sel):
    session = Session(mode=regs.MODE_TOPUP, domains=0b0111, pulse_count=[2, 2, 2, 1] + [1] * 4,
                      pulse_start=[0, 1, 2, 0] + [0] * 4)
    line = timeline.LoadTimeline.for_session(Globals(div_sel=div_sel), session, REFERENCE)
    div, half = line.div, line.half
    assert line.init == 8 and line.window == max(1 + 4 + max(1, half), 8)
    if div == 2:
        assert line.window == 8 and line.period == 128 * 2 + 8

    # Take one word per INIT cycle, then one per slice edge
    edges = line.channel_edges()
    assert len(edges) == 8 + 128 and edges == sorted(set(edges))
    assert edges[8:] == [line.slice_edge(t) for t in range(128)]
    assert edges[7] == line.slice_edge(0) - 2
    assert edges[0] >= line.slice_edge(127) - line.period + 1
    assert line.strobe_cycles() == [edge - 1 for edge in edges]

    # Take the mask seed after the previous load's last step
    seed_edge = line.topup_mask_seed()
    assert seed_edge == line.topup_init_edges()[0]
    assert seed_edge - line.period == edges[0]
    assert seed_edge > line.slice_edge(127)
    assert line.events()["topup_mask_seed"] == seed_edge
    progress(f"DIV {div}: window {line.window}, period {line.period}, mask seed at "
             f"W0 {seed_edge - line.w0:+d}")


def test_topup_configuration_check():
    session = Session(mode=regs.MODE_TOPUP, domains=1, patterns=4, seed_base=7, reseed=1)
    run = Globals(sessions=1)
    assert config_check.check(run, [session], REFERENCE) == (0, 0)
    assert config_check.check(run, [session], REFERENCE, (regs.MODE_BIST,)) == \
        (config_check.MODE, 0)
    session.init = 65
    assert config_check.check(run, [session], REFERENCE, TOPUP_MODES) == (config_check.INIT, 0)
    session.init = 64
    assert config_check.check(run, [session], REFERENCE, TOPUP_MODES) == (0, 0)
    result = LbistModel(REFERENCE, modes=(regs.MODE_BIST,)).run(run, [session], InvertCut())
    assert result.error_code == config_check.MODE
