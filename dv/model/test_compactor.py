# Compactor and MISR tests

import galois
import numpy as np
import pytest

from dv.model import compactor, ring, slow_reference

GF2 = galois.GF(2)


def progress(message):
    print(f"[test_compactor] {message}", flush=True)


def test_triple_list_matches_rotation_classes():
    for width in range(16, 65):
        assert compactor.triple_list(width) == slow_reference.triples(width), f"M = {width}"
    assert compactor.triple_list(16)[:4] == ((1, 1), (1, 2), (1, 3), (1, 4))
    progress("G(M) equals the sorted rotation classes for M = 16 to 64")


@pytest.mark.parametrize("width", [16, 17, 24, 32, 48, 64])
def test_column_properties(width):
    chains = min(512, compactor.max_chains(width))
    assert chains == 512, f"a {width}-bit MISR cannot serve 512 chains"
    columns = [compactor.column(c, width) for c in range(chains)]
    assert all(len(col) in (1, 3) and len(set(col)) == len(col) for col in columns)
    assert all(0 <= position < width for col in columns for position in col)
    assert columns[:width] == [(c,) for c in range(width)]
    assert len(set(columns)) == chains, "two chains share a column"

    # One chain, or two chains in one slice, always change the MISR input
    masks = np.array(compactor.column_masks(chains, width), dtype=np.uint64)
    assert np.all(masks != 0)
    pairs = masks[:, np.newaxis] ^ masks[np.newaxis, :]
    assert np.count_nonzero(pairs == 0) == chains
    progress(f"M = {width}: 512 distinct odd-weight columns")


def test_first_three_input_columns():
    # Chain M uses the first triple (1, 1, M - 2) at r = 0
    assert compactor.column(16, 16) == (0, 1, 2)
    assert compactor.column(17, 16) == (1, 2, 3)
    assert compactor.column(31, 16) == (0, 1, 15)
    assert compactor.column(32, 16) == (0, 1, 3)


def test_compactor_inputs():
    rng = np.random.default_rng(1)
    for chains, width in ((32, 32), (512, 16), (70, 64), (5, 16)):
        unit = compactor.Compactor(chains, width)
        bits = rng.integers(0, 2, (200, chains)).astype(np.uint8)
        words = unit.inputs(bits)
        for n in range(bits.shape[0]):
            expected = 0
            for c in np.flatnonzero(bits[n]):
                for position in slow_reference.misr_positions(int(c), width):
                    expected ^= 1 << position
            assert int(words[n]) == expected
    progress("MISR input words match the column definition")


@pytest.mark.parametrize("width", [16, 32, 61, 64])
def test_misr_is_multiplication_by_x(width):
    rng = np.random.default_rng(width)
    p = slow_reference.misr_poly(width)
    x = galois.Poly([1, 0], field=GF2)
    misr = compactor.Misr(width)
    expected = galois.Poly.Zero(GF2)
    words = [int(v) % (1 << width) for v in rng.integers(0, 1 << 63, 300, dtype=np.int64)]
    for word in words:
        misr.step(word)
        expected = (expected * x + slow_reference.word_to_poly(word, width)) % p
        assert misr.state == slow_reference.poly_to_word(expected)
    batch = compactor.Misr(width)
    assert batch.run(words) == misr.state
    progress(f"M = {width}: 300 steps agree with x * m(x) + in(x) mod p(x)")


def test_misr_feedback_by_hand():
    # x^16 + x^5 + x^3 + x^2 + 1: the top bit folds back onto stages 0, 2, 3 and 5
    assert ring.poly_mask(16) == 0x2D
    misr = compactor.Misr(16)
    misr.state = 0x8000
    assert misr.step(0) == 0x002D
    misr.state = 0x8001
    assert misr.step(1) == 0x002E
    misr.state = 0x4000
    assert misr.step(0x8000) == 0x0000
