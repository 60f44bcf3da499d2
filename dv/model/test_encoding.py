# Top-up encoding tests

import numpy as np
import pytest

from dv.model import encoding, solver

SAMPLE_CUBES = 200
CARE_BITS = 400
CHECKED_CUBES = 25
SEED = 7


def progress(message):
    print(f"[test_encoding] {message}", flush=True)


@pytest.fixture(scope="module")
def sample():
    progress(f"{SAMPLE_CUBES} random cubes of {CARE_BITS} care bits in the reference configuration")
    return encoding.measure(SAMPLE_CUBES, CARE_BITS, seed=SEED, check=CHECKED_CUBES)


def test_first_solve_fraction(sample):
    progress(f"{sample.solved} of {sample.cubes} solved on the first solve "
             f"({100 * sample.fraction:.1f}%), INIT_eff {sample.init}")
    assert sample.init == 8
    assert sample.fraction >= encoding.TARGET, \
        f"{100 * sample.fraction:.1f}% of cubes solve, the target is {100 * encoding.TARGET:.0f}%"


def test_solved_cubes_decompress(sample):
    assert sample.checked_cubes == min(CHECKED_CUBES, sample.solved) and sample.checked_cubes
    assert sample.checked_bits == CARE_BITS * sample.checked_cubes
    assert sample.mismatch_count == 0, sample.mismatches[:3]
    progress(f"{sample.checked_cubes} cubes, {sample.checked_bits} care bits loaded as solved")


def test_decompression_check_finds_a_wrong_word():
    rng = np.random.default_rng(3)
    topup = solver.TopUpSolver(encoding.REFERENCE)
    cube = encoding.random_cube(rng, encoding.REFERENCE, 100)
    words = topup.solve(care_cells=cube).words

    # Flip channel 0 in the word that presents slice 40 and expect the cells it feeds to differ
    words[topup.init + 39] ^= 1
    result = encoding.EncodingResult(encoding.REFERENCE, topup.init, 1, 100)
    encoding.check_decompression(encoding.REFERENCE, 0, [(cube, words)], result)
    late = [bit for bit in cube if 127 - bit[1] >= 40]
    assert result.mismatch_count > 0 and len(late) > result.mismatch_count
    progress(f"one flipped channel bit breaks {result.mismatch_count} of {len(late)} later care bits")


def test_report_text():
    result = encoding.EncodingResult(encoding.REFERENCE, 8, 10, 400, solved=9, checked_cubes=9,
                                     checked_bits=3600)
    text = encoding.report_text(result)
    assert "9 (90.0%)" in text and "fail" in text
    result.solved = 10
    assert "pass" in encoding.report_text(result)
