# GF(2) solver tests

import galois
import numpy as np
import pytest

from dv.model import regs, ring, solver
from dv.model.build_params import REFERENCE, SMALL_BUILD
from dv.model.lbist_model import LbistModel, XInMisrError
from dv.model.regs import Globals, Session
from dv.model.tiny_cut import TinyCut

GF2 = galois.GF(2)
TOPUP_MODES = (regs.MODE_BIST, regs.MODE_TOPUP)


def progress(message):
    print(f"[test_solver] {message}", flush=True)


def parity(value):
    return bin(value).count("1") & 1


# Linear systems


def test_small_system_by_hand():
    # Solve x0 ^ x1 = 1, x1 ^ x2 = 0 and x0 = 1, whose only solution is (1, 0, 0)
    rows = [[1, 1, 0], [0, 1, 1], [1, 0, 0]]
    values, rank = solver.solve_system(rows, [1, 0, 1], 3)
    assert values.tolist() == [1, 0, 0] and rank == 3

    # Leave x2 free with x0 ^ x1 = 1 alone
    values, rank = solver.solve_system([[1, 1, 0]], [1], 3)
    assert rank == 1 and values.tolist() == [1, 0, 0]
    for seed in range(8):
        values, _ = solver.solve_system([[1, 1, 0]], [1], 3, np.random.default_rng(seed))
        assert values[0] ^ values[1] == 1

    # Add the sum of the first two equations with the other value
    with pytest.raises(solver.Unsolvable) as error:
        solver.solve_system(rows[:2] + [[1, 0, 1]], [1, 0, 0], 3)
    assert (error.value.equations, error.value.rank) == (3, 2)
    progress(f"hand-worked system, contradiction reported: {error.value}")


def test_random_systems_against_galois():
    rng = np.random.default_rng(13)
    solved = failed = 0
    for _ in range(60):
        equations, variables = int(rng.integers(1, 50)), int(rng.integers(1, 40))
        rows = rng.integers(0, 2, (equations, variables))
        rhs = rng.integers(0, 2, equations)
        augmented = np.column_stack([rows, rhs])
        consistent = np.linalg.matrix_rank(GF2(rows)) == np.linalg.matrix_rank(GF2(augmented))
        try:
            values, rank = solver.solve_system(rows, rhs, variables, rng)
        except solver.Unsolvable:
            assert not consistent
            failed += 1
            continue
        assert consistent and rank == np.linalg.matrix_rank(GF2(rows))
        assert np.array_equal((rows @ values) % 2, rhs)
        solved += 1
    assert solved and failed
    progress(f"{solved} consistent and {failed} inconsistent random systems")


def test_matrices_follow_the_ring_step():
    for width in (16, 32, 45, 64):
        poly = ring.poly_mask(width)
        transition = solver.transition_matrix(width)
        rng = np.random.default_rng(width)
        for _ in range(20):
            state = int(rng.integers(0, 1 << 62)) % (1 << width)
            bits = np.array([(state >> i) & 1 for i in range(width)])
            assert solver.bits_to_int((transition @ bits) % 2) == ring.step(state, width, poly)
    for n in (1, 3, 4, 16):
        injection = solver.injection_matrix(32, n)
        for k in range(n):
            assert solver.bits_to_int(injection[:, k]) == ring.injection_vector(1 << k, n, 32)


# BIST mask seeds


def mask_select(seed, width, chain, slice_index, num_chains):
    """sel(chain, slice) by stepping the mask LFSR."""
    poly = ring.poly_mask(width)
    state = seed
    for _ in range(slice_index):
        state = ring.step(state, width, poly)
    return parity(ring.ps_taps(width, num_chains)[chain] & state)


def test_mask_seed_selects_every_x_cell():
    rng = np.random.default_rng(1)
    params = SMALL_BUILD
    mask_solver = solver.MaskSolver(params)
    for trial in range(20):
        listed = sorted(int(v) for v in rng.choice(256, 8, replace=False))
        x_cells = {(int(rng.integers(32)), int(rng.choice(listed))) for _ in range(12)}
        unmasked = {(int(rng.integers(32)), int(rng.choice(listed))) for _ in range(8)} - x_cells
        seed = mask_solver.seed(sorted(x_cells), listed, sorted(unmasked), rng)
        assert 0 <= seed < 1 << 32
        for chain, t in x_cells:
            assert mask_select(seed, 32, chain, t, 32) == 1, f"trial {trial}: X ({chain}, {t})"
        for chain, t in unmasked:
            assert mask_select(seed, 32, chain, t, 32) == 0, f"trial {trial}: keep ({chain}, {t})"
    progress("20 seeds select 12 X cells and leave 8 cells each in 8 listed slices")


def test_mask_seed_for_every_chain_in_a_slice():
    # Every tap has odd weight, so the all-ones state selects every chain
    taps = ring.ps_taps(32, 32)
    assert all(parity(tap) for tap in taps)
    seed = solver.mask_seed(SMALL_BUILD, [(c, 0) for c in range(32)], [0])
    assert all(mask_select(seed, 32, c, 0, 32) for c in range(32))
    progress(f"seed {seed:#x} selects all 32 chains in slice 0")


def test_mask_seed_errors():
    with pytest.raises(ValueError, match="outside the X slice list"):
        solver.mask_seed(SMALL_BUILD, [(3, 5)], [4, None, 6])
    with pytest.raises(ValueError, match="outside the chains"):
        solver.mask_seed(SMALL_BUILD, [(32, 5)], [5])
    with pytest.raises(solver.Unsolvable):
        solver.mask_seed(SMALL_BUILD, [(3, 5)], [5], unmasked=[(3, 5)])

    # Keep 63 chains in slice 0, which leaves no state that selects the last one
    with pytest.raises(solver.Unsolvable) as error:
        solver.mask_seed(REFERENCE, [(63, 0)], [0], unmasked=[(c, 0) for c in range(63)])
    progress(f"unsolvable mask reported: {error.value}")


def test_mask_seed_masks_the_model_x():
    params = dict(SMALL_BUILD, NUM_CHAINS=8, MAX_CHAIN_LEN=16,
                  chain_lengths=[16, 15, 9, 16, 3, 16, 12, 16], chain_domains=[0, 1] * 4)
    x_cells = [15, 16 + 14, 16 + 15 + 9 + 16 + 1]
    cut = TinyCut(params["chain_lengths"], params["chain_domains"], x_cells=x_cells)
    positions = [(0, 0), (1, 0), (4, 1)]
    lengths = params["chain_lengths"]
    assert [solver.unload_slice_of_cell(0, 15, lengths), solver.unload_slice_of_cell(1, 14, lengths),
            solver.unload_slice_of_cell(4, 1, lengths)] == [0, 0, 1]
    seed = solver.mask_seed(params, positions, [0, 1])
    run = Globals(sessions=1, seeds=[0x1357])
    session = Session(domains=3, patterns=6, dynamic_masking=1, mask_seed=seed, xslices=[0, 1])
    LbistModel(params).run(run, [session], cut, compare=False)
    session.mask_seed = solver.mask_seed(params, positions[1:], [0, 1], positions[:1])
    with pytest.raises(XInMisrError):
        LbistModel(params).run(run, [session], cut, compare=False)
    progress(f"seed {seed:#x} masks the three X cells, a seed without chain 0 does not")


# Top-up channel words


def random_cube(rng, params, care_bits):
    cells = rng.choice(params["NUM_CHAINS"] * params["MAX_CHAIN_LEN"], care_bits, replace=False)
    length = params["MAX_CHAIN_LEN"]
    return [(int(c) // length, int(c) % length, int(rng.integers(0, 2))) for c in cells]


def decompress(params, words, init):
    """Slices [L, chains] and mask seed of one top-up load, through the ring model."""
    W = params["PRPG_WIDTH"]
    states, seed = ring.topup_states(words, init, params["MAX_CHAIN_LEN"], W, ring.poly_mask(W),
                                     params["NUM_CHANNELS"])
    return ring.PhaseShifter(W, params["NUM_CHAINS"]).outputs(states), seed


@pytest.mark.parametrize("params,init,care_bits", [(REFERENCE, 0, 200), (SMALL_BUILD, 0, 150),
                                                   (SMALL_BUILD, 3, 60)])
def test_topup_cube_decompresses(params, init, care_bits):
    rng = np.random.default_rng(care_bits + init)
    topup = solver.TopUpSolver(params, init)
    L = params["MAX_CHAIN_LEN"]
    solved = 0
    for _ in range(5):
        cube = random_cube(rng, params, care_bits)

        # Confirm a refusal by the ranks of the system and of the augmented system
        try:
            solution = topup.solve(care_cells=cube, rng=rng)
        except solver.Unsolvable:
            rows, rhs = topup.care_equations(care_cells=cube)
            assert np.linalg.matrix_rank(GF2(rows)) < \
                np.linalg.matrix_rank(GF2(np.column_stack([rows, rhs])))
            continue
        solved += 1
        assert len(solution.words) == topup.init + L
        assert max(solution.words) < 1 << params["NUM_CHANNELS"]
        slices, seed = decompress(params, solution.words, topup.init)
        assert seed == solution.mask_seed
        for chain, cell, value in cube:
            assert slices[L - 1 - cell, chain] == value, f"care bit ({chain}, {cell})"

        # Give the same cube by slice and expect the same equations
        by_slice = [(c, L - 1 - cell, v) for c, cell, v in cube]
        a = topup.care_equations(care_cells=cube)
        b = topup.care_equations(care_slices=by_slice)
        assert np.array_equal(a[0], b[0]) and np.array_equal(a[1], b[1])
    assert solved >= 3
    progress(f"{params['NUM_CHAINS']} chains, INIT {topup.init}: {solved} of 5 cubes of "
             f"{care_bits} care bits solved and decompress to their care bits")


def test_topup_unsolvable_cubes():
    topup = solver.TopUpSolver(REFERENCE)
    with pytest.raises(solver.Unsolvable):
        topup.solve(care_cells=[(5, 17, 0), (9, 3, 1), (5, 17, 1)])

    # Slice 0 depends on 32 variables only, so 64 random values there cannot all hold
    rng = np.random.default_rng(2)
    with pytest.raises(solver.Unsolvable) as error:
        topup.solve(care_slices=[(c, 0, int(rng.integers(0, 2))) for c in range(64)])
    assert error.value.rank == 32
    with pytest.raises(ValueError, match="outside the chains"):
        topup.solve(care_slices=[(64, 0, 1)])
    progress(f"unsolvable cube reported: {error.value}")


def test_topup_mask_equations_mask_the_response():
    params = dict(SMALL_BUILD, NUM_CHAINS=12, MAX_CHAIN_LEN=20, NUM_CHANNELS=3,
                  chain_lengths=[20, 18, 20, 11, 20, 20, 7, 20, 20, 15, 20, 20],
                  chain_domains=[0, 1] * 6)
    lengths = params["chain_lengths"]
    offsets = np.concatenate([[0], np.cumsum(lengths)[:-1]])
    x_cells = [int(offsets[1] + 17), int(offsets[6] + 2), int(offsets[9] + 5)]
    positions = [(1, 0), (6, 4), (9, 9)]
    cut = TinyCut(lengths, params["chain_domains"], x_cells=x_cells)
    listed = [0, 9]
    rng = np.random.default_rng(6)
    topup = solver.TopUpSolver(params, init=4)
    patterns = 4
    cubes = [random_cube(rng, dict(params, MAX_CHAIN_LEN=7), 20) for _ in range(patterns)]
    words, seeds = [], []
    for cube in cubes:
        solution = topup.solve(care_cells=cube, x_cells=positions, xslices=listed, rng=rng)
        words.append(solution.words)
        seeds.append(solution.mask_seed)

    # Check the three top bits, because slice 4 is not listed
    width = params["PRPG_WIDTH"]
    for seed in seeds:
        state = seed
        for _ in range(4):
            state = ring.step(state, width, ring.poly_mask(width))
        assert state >> (width - 3) == 0b111
    model = LbistModel(params, modes=TOPUP_MODES)
    run = Globals(sessions=1)
    session = Session(mode=regs.MODE_TOPUP, domains=3, patterns=patterns, init=4,
                      dynamic_masking=1, xslices=listed, channel_words=words)
    trace = model.run(run, [session], cut, compare=False).sessions[0].trace
    assert trace.mask_seeds[1:patterns + 1].tolist() == seeds
    for j, cube in enumerate(cubes):
        for chain, cell, value in cube:
            position = offsets[chain] + cell
            assert trace.loaded_states[j, position] == value, f"pattern {j} cell ({chain}, {cell})"

    # Drop the mask equations and expect the X at the MISR
    session.channel_words = [topup.solve(care_cells=cube, rng=rng).words for cube in cubes]
    with pytest.raises(XInMisrError):
        model.run(run, [session], cut, compare=False)
    progress(f"mask seeds {[hex(s) for s in seeds]} mask X at {positions}")
