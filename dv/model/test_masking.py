# Dynamic X masking tests

import numpy as np
import pytest

from dv.model import ring, slow_reference, solver
from dv.model.build_params import SMALL_BUILD
from dv.model.lbist_model import LbistModel, XInMisrError
from dv.model.regs import Globals, Session
from dv.model.tiny_cut import TinyCut

X = 2
TWO_CHAINS = dict(NUM_CHAINS=2, MAX_CHAIN_LEN=2, NUM_CHANNELS=1, NUM_DOMAINS=1, PRPG_WIDTH=16,
                  MISR_WIDTH=16, NUM_SESSIONS=1, NUM_SEEDS=1, GOLDEN_DEPTH=2, NUM_TP_CTRL=0,
                  NUM_TP_OBS=0)


def progress(message):
    print(f"[test_masking] {message}", flush=True)


class InvertCut:
    """Every cell captures its own inverse, and the listed cells capture X."""

    def __init__(self, x_cells=()):
        self.x_cells = list(x_cells)

    def capture(self, states, slots, tp_ctrl, tp_obs):
        captured = 1 - np.asarray(states, dtype=np.uint8)
        captured[:, self.x_cells] = X
        return captured


def bit(value, index):
    return (value >> index) & 1


# Hand-worked cases


def test_two_chains_by_hand():
    """Two chains of two cells, X in the tail of chain 0, ring seed 1 and mask seed 1 << s.

    Without feedback, slice t of load j is tap bit 2j + t and M(t) is 1 << (s + t), so
    sel(c, t) is bit s + t of tap c. Stage s is the lowest tap of chain 0.
    """
    model = LbistModel(TWO_CHAINS)
    tap = ring.ps_taps(16, 2)
    s = (tap[0] & -tap[0]).bit_length() - 1
    assert s + 1 < 15, "the mask LFSR must not reach its feedback stage in this case"
    progress(f"taps {tap[0]:#06x} and {tap[1]:#06x}")
    cut = InvertCut(x_cells=[1])
    run = Globals(sessions=1, seeds=[1], goldens=[0, 0])

    # List slice 0, so chain 0 and every chain with tap bit s are masked there
    session = Session(domains=1, patterns=2, checkpoint=1, dynamic_masking=1, mask_seed=1 << s,
                      xslices=[0])
    result = model.run(run, [session], cut, compare=False)
    trace = result.sessions[0].trace
    expected_mask = [[1, bit(tap[1], s)], [0, 0]]
    assert trace.unload_masks[1].astype(int).tolist() == expected_mask
    assert trace.unload_masks[2].astype(int).tolist() == expected_mask
    signatures = []
    for j in (1, 2):
        chain1_slice0 = 0 if bit(tap[1], s) else 1 - bit(tap[1], 2 * (j - 1))
        in0 = chain1_slice0 << 1
        in1 = (1 - bit(tap[0], 2 * j - 1)) | (1 - bit(tap[1], 2 * j - 1)) << 1
        signatures.append((in0 << 1) ^ in1)
    assert result.sessions[0].signatures == signatures
    progress(f"slice 0 listed: masks {expected_mask}, signatures {signatures}")

    # List slices 0 and 1, so slice 1 masks every chain with tap bit s + 1
    session.xslices = [1, 0]
    result = model.run(run, [session], cut, compare=False)
    trace = result.sessions[0].trace
    expected_mask = [[1, bit(tap[1], s)], [bit(tap[0], s + 1), bit(tap[1], s + 1)]]
    assert trace.unload_masks[1].astype(int).tolist() == expected_mask
    signatures = []
    for j in (1, 2):
        chain1_slice0 = 0 if bit(tap[1], s) else 1 - bit(tap[1], 2 * (j - 1))
        in1 = 0 if bit(tap[0], s + 1) else 1 - bit(tap[0], 2 * j - 1)
        in1 |= (0 if bit(tap[1], s + 1) else 1 - bit(tap[1], 2 * j - 1)) << 1
        signatures.append((chain1_slice0 << 2) ^ in1)
    assert result.sessions[0].signatures == signatures
    progress(f"slices 0 and 1 listed: masks {expected_mask}, signatures {signatures}")


def test_two_chains_x_reaches_misr():
    model = LbistModel(TWO_CHAINS)
    tap = ring.ps_taps(16, 2)
    cut = InvertCut(x_cells=[1])
    run = Globals(sessions=1, seeds=[1], goldens=[0, 0])
    unused_stage = next(i for i in range(16) if not bit(tap[0], i))
    cases = {
        "masking off": Session(domains=1, patterns=2, mask_seed=1, xslices=[0]),
        "slice not listed": Session(domains=1, patterns=2, dynamic_masking=1, mask_seed=1,
                                    xslices=[1]),
        "chain not selected": Session(domains=1, patterns=2, dynamic_masking=1,
                                      mask_seed=1 << unused_stage, xslices=[0]),
        "seed above the width": Session(domains=1, patterns=2, dynamic_masking=1,
                                        mask_seed=1 << 16, xslices=[0]),
    }
    for label, session in cases.items():
        with pytest.raises(XInMisrError) as error:
            model.run(run, [session], cut, compare=False)
        assert (error.value.chain, error.value.load, error.value.slice_index) == (0, 1, 0), label
        progress(f"{label}: {error.value}")


def test_bist_ignores_the_top_bit_enable():
    """A mask state with its three top bits set enables a slice in top-up sessions only."""
    model = LbistModel(TWO_CHAINS)
    seed = 0b111 << 12
    states = ring.mask_states(seed, 2, 16, ring.poly_mask(16))
    assert states[1] >> 13 == 0b111
    session = Session(domains=1, patterns=1, dynamic_masking=1, mask_seed=seed, xslices=[])
    trace = model.run(Globals(sessions=1, seeds=[1]), [session], InvertCut(),
                      compare=False).sessions[0].trace
    assert not trace.unload_masks.any()


# Bit-level reference


def x_positions(model, run, sessions, cut):
    """(chain, unload slice) of every X that reaches the unload, per session."""
    masked_run = Globals(**{**vars(run), "static_mask": (1 << model.num_chains) - 1})
    plain = [Session(**{**vars(s), "dynamic_masking": 0}) for s in sessions]
    result = model.run(masked_run, plain, cut, compare=False)
    positions = []
    for outcome in result.sessions:
        unload = outcome.trace.unload_slices[1:]
        cells = {(int(c), int(t)) for _, t, c in np.argwhere(unload == X)}
        positions.append(sorted(cells))
    return positions


def compare_masks(params, run, sessions, cut):
    model = LbistModel(params)
    result = model.run(run, sessions, cut, compare=False)
    for index in range(run.sessions):
        masks = []
        slices, loaded, unloads, signatures = slow_reference.session(
            params, model.chain_lengths, run, sessions[index], cut, masks=masks)
        trace = result.sessions[index].trace
        assert np.array_equal(trace.load_slices, np.array(slices))
        for load in range(1, sessions[index].patterns + 1):
            assert np.array_equal(trace.unload_slices[load], np.array(unloads[load]))
            assert np.array_equal(trace.unload_masks[load].astype(int), np.array(masks[load])), \
                f"session {index} load {load}: masks differ"
        assert result.sessions[index].signatures == signatures
        progress(f"session {index}: {int(trace.unload_masks.sum())} masked bits and "
                 f"{len(signatures)} signatures match the reference")
    return result


@pytest.mark.parametrize("case", ["one_session", "two_sessions", "with_static"])
def test_dynamic_mask_against_bit_level_reference(case):
    rng = np.random.default_rng(21)
    params = dict(SMALL_BUILD, NUM_CHAINS=24, MAX_CHAIN_LEN=12, PRPG_WIDTH=19, MISR_WIDTH=16,
                  NUM_DOMAINS=3)
    C, L = params["NUM_CHAINS"], params["MAX_CHAIN_LEN"]
    lengths = [L] + [int(v) for v in rng.integers(3, L + 1, C - 1)]
    domains = [c % 3 for c in range(C)]
    params.update(chain_lengths=lengths, chain_domains=domains)
    offsets = np.concatenate([[0], np.cumsum(lengths)[:-1]])
    x_cells = [int(offsets[3] + lengths[3] - 1), int(offsets[10] + 1), int(offsets[17] + 2)]
    cut = TinyCut(lengths, domains, x_cells=x_cells)
    model = LbistModel(params)
    run = Globals(sessions=1, seeds=[int(v) for v in rng.integers(1, 1 << 19, 8)])
    sessions = [Session(domains=0b111, patterns=5, checkpoint=2, fill=1, reseed=3)]
    if case == "two_sessions":
        run.sessions = 2
        sessions.append(Session(domains=0b011, patterns=4, seed_base=3, golden_base=3,
                                pulse_count=[1, 2] + [1] * 6))
    if case == "with_static":
        run.static_mask = 1 << 10

    # Solve a seed per session for the X positions it unloads, plus spare slices
    for session, positions in zip(sessions, x_positions(model, run, sessions, cut)):
        slices = sorted({t for _, t in positions} | {0, L - 1})
        spare = [t for t in range(L) if t not in slices][:2]
        session.dynamic_masking = 1
        session.xslices = slices + spare
        keep = [(c, t) for c in range(4) for t in spare[:1] if (c, t) not in positions]
        session.mask_seed = solver.mask_seed(params, positions, session.xslices, keep, rng)
        progress(f"X at {positions}, slices {session.xslices}, seed {session.mask_seed:#x}")
    result = compare_masks(params, run, sessions, cut)

    # Expect only the static mask in unlisted slices
    static = np.array([(run.static_mask >> c) & 1 for c in range(C)], dtype=bool)
    for session, outcome in zip(sessions, result.sessions):
        unlisted = [t for t in range(L) if t not in session.xslices]
        assert np.array_equal(outcome.trace.unload_masks[1:, unlisted],
                              np.broadcast_to(static, (session.patterns, len(unlisted), C)))

    # Leave one X unselected and expect both models to flag it
    session = sessions[0]
    positions = x_positions(model, run, sessions, cut)[0]
    wrong = solver.mask_seed(params, positions[1:], session.xslices, positions[:1], rng)
    sessions[0] = Session(**{**vars(session), "mask_seed": wrong})
    with pytest.raises(XInMisrError) as error:
        model.run(run, sessions, cut, compare=False)
    assert (error.value.chain, error.value.slice_index) == positions[0]
    with pytest.raises(slow_reference.XReachedMisr):
        slow_reference.session(params, model.chain_lengths, run, sessions[0], cut)
    progress(f"wrong seed {wrong:#x}: {error.value}")


def test_mask_brute_force_over_all_cells():
    """Every (chain, slice) of a mask against a direct parity of the stepped LFSR."""
    params = dict(SMALL_BUILD, NUM_CHAINS=40, MAX_CHAIN_LEN=20, PRPG_WIDTH=23)
    model = LbistModel(params)
    width, poly = 23, ring.poly_mask(23)
    taps = ring.ps_taps(width, 40)
    rng = np.random.default_rng(4)
    for _ in range(10):
        seed = int(rng.integers(1, 1 << width))
        listed = sorted(int(v) for v in rng.choice(20, 5, replace=False))
        for mode in (0, 1):
            session = Session(mode=mode, dynamic_masking=1, mask_seed=seed, xslices=listed)
            mask = model.dynamic_mask(session, seed)
            state = seed
            for t in range(20):
                top = state >> (width - 3) == 0b111
                enable = t in listed or (mode == 1 and top)
                expected = [enable and bin(tap & state).count("1") % 2 == 1 for tap in taps]
                assert mask[t].tolist() == expected, f"seed {seed:#x} slice {t} mode {mode}"
                state = ring.step(state, width, poly)
    progress("10 seeds, BIST and top-up enables, every cell matches")
