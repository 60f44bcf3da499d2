# Ring generator, tables and phase shifter tests

import galois
import numpy as np
import pytest

from dv.model import ring

GF2 = galois.GF(2)
WIDTHS = range(16, 65)


def progress(message):
    print(f"[test_ring] {message}", flush=True)


def table_poly(width):
    mask = ring.poly_mask(width)
    return galois.Poly([1] + [(mask >> i) & 1 for i in range(width - 1, -1, -1)], field=GF2)


def transition_matrix(width):
    """Column i is the ring step of unit vector i."""
    poly = ring.poly_mask(width)
    columns = [ring.step(1 << i, width, poly) for i in range(width)]
    return GF2([[(columns[i] >> row) & 1 for i in range(width)] for row in range(width)])


def evaluate_at_matrix(p, matrix):
    """p(A) by Horner's rule over GF(2)."""
    identity = GF2(np.eye(matrix.shape[0], dtype=int))
    result = GF2(np.zeros(matrix.shape, dtype=int))
    for coefficient in p.coeffs:
        result = result @ matrix + identity * coefficient
    return result


# Polynomial table


def test_polynomials_with_galois():
    for width in WIDTHS:
        p = table_poly(width)
        assert p.is_primitive(), f"width {width}: {p} is not primitive"
        assert p == galois.primitive_poly(2, width, terms="min", method="min"), \
            f"width {width}: {p} is not the smallest primitive polynomial of fewest terms"

        # A trinomial table entry is minimal, otherwise no trinomial may be primitive
        terms = len(p.nonzero_degrees)
        if terms > 3:
            for k in range(1, width):
                trinomial = galois.Poly.Degrees([width, k, 0], field=GF2)
                assert not trinomial.is_primitive(), f"width {width}: {trinomial} has fewer terms"

        # p(A) = 0 with p irreducible of degree W makes p the characteristic polynomial of A
        assert not np.any(evaluate_at_matrix(p, transition_matrix(width))), f"width {width}"
    progress(f"widths {WIDTHS.start} to {WIDTHS.stop - 1}: primitive, minimal, companion matrix")


def test_matrix_check_rejects_a_wrong_polynomial():
    width = 32
    wrong = table_poly(width) + galois.Poly.Degrees([1], field=GF2)
    assert np.any(evaluate_at_matrix(wrong, transition_matrix(width)))


@pytest.mark.parametrize("width", [16, 17, 19])
def test_ring_period(width):
    poly = ring.poly_mask(width)
    period = (1 << width) - 1
    states, final = ring.run_states(1, period, width, poly)
    assert final == 1
    assert len(set(states)) == period
    progress(f"width {width}: period {period}")


@pytest.mark.parametrize("width", [16, 32, 45, 64])
def test_output_sequence_polynomial(width):
    states, _ = ring.run_states(0x1234 | 1 << (width - 1), 4 * width, width, ring.poly_mask(width))
    sequence = GF2([(s >> (width - 1)) & 1 for s in states])
    assert galois.berlekamp_massey(sequence) == table_poly(width)


def test_step_formula_bit_by_bit():
    rng = np.random.default_rng(11)
    for width in (16, 33, 64):
        poly = ring.poly_mask(width)
        c = [(poly >> i) & 1 for i in range(width)]
        for _ in range(50):
            state = int(rng.integers(0, 1 << 62)) % (1 << width)
            inj = int(rng.integers(0, 1 << 62)) % (1 << width)
            s = [(state >> i) & 1 for i in range(width)]
            j = [(inj >> i) & 1 for i in range(width)]
            expected = [s[width - 1] ^ j[0]] + [s[i - 1] ^ (c[i] & s[width - 1]) ^ j[i]
                                                 for i in range(1, width)]
            assert ring.step(state, width, poly, inj) == sum(b << i for i, b in enumerate(expected))


# Phase shifter


def test_phase_shifter_outputs():
    rng = np.random.default_rng(5)
    for width, chains in ((16, 512), (32, 64), (57, 300), (64, 512)):
        shifter = ring.PhaseShifter(width, chains)
        states = [int(v) % (1 << width) for v in rng.integers(0, 1 << 63, 40, dtype=np.int64)]
        bits = shifter.outputs(states)
        for n, state in enumerate(states):
            expected = [bin(tap & state).count("1") & 1 for tap in ring.ps_taps(width, chains)]
            assert bits[n].tolist() == expected
    progress("vectorised phase shifter matches the parity definition")


def window_values(outputs, width, count):
    """Value of the width-bit window starting at each step, one column per output."""
    values = np.zeros((count, outputs.shape[1]), dtype=np.uint64)
    for k in range(width):
        values |= outputs[k:k + count].astype(np.uint64) << np.uint64(k)
    return values


@pytest.mark.parametrize("width,log2_chains", [(16, 9), (16, 5), (20, 9), (23, 9), (32, 9),
                                                (64, 9)])
def test_separation_brute_force(width, log2_chains):
    """No output reproduces another within SEP steps in either direction."""
    chains = 1 << log2_chains
    sep = ring.ps_sep(width, log2_chains)
    shifter = ring.PhaseShifter(width, chains)
    states, _ = ring.run_states(1, sep + width, width, ring.poly_mask(width))
    values = window_values(shifter.outputs(states), width, sep)

    # A window of W outputs fixes the whole sequence, so a shared window is a shared sequence
    starts = values[0]
    flat = values.ravel()
    order = np.argsort(flat, kind="stable")
    positions = np.searchsorted(flat[order], starts)
    violations = []
    for j, start in enumerate(starts):
        index = positions[j]
        while index < flat.size and flat[order[index]] == start:
            d, k = divmod(int(order[index]), chains)
            if k != j:
                violations.append((j, k, d))
            index += 1
    assert not violations, f"outputs closer than SEP({width}, {log2_chains}) = {sep}: {violations[:5]}"
    progress(f"SEP({width}, {log2_chains}) = {sep} holds for all {chains} outputs")


def test_separation_direct_sequences():
    """A few pairs of width-16 outputs compared over a whole period."""
    width = 16
    sep = ring.ps_sep(width, 9)
    states, _ = ring.run_states(1, (1 << width) - 1, width, ring.poly_mask(width))
    outputs = ring.PhaseShifter(width, 512).outputs(states)
    for j, k in ((0, 1), (0, 511), (100, 300), (256, 257)):
        a, b = outputs[:, j], outputs[:, k]
        for d in range(sep):
            assert not np.array_equal(a, np.roll(b, -d)), f"outputs {j}, {k} match at {d}"
            assert not np.array_equal(b, np.roll(a, -d)), f"outputs {k}, {j} match at {d}"
    progress(f"4 pairs of width 16 differ at every shift below {sep}")


def test_legal_region_statements():
    for width in WIDTHS:
        seps = [ring.ps_sep(width, b) for b in range(10)]
        assert seps[0] == 4096
        assert all(a >= b for a, b in zip(seps, seps[1:])), f"width {width}: {seps}"
        if width >= 24:
            assert seps == [4096] * 10, f"width {width}: {seps}"


def test_legal_region_example():
    assert ring.ps_sep(16, 5) == 511, "the legal region example gives SEP(16, 5) = 511"
    assert ring.ps_sep(16, 9) == 31, "the legal region example gives SEP(16, 9) = 31"
    assert ring.ps_sep(23, 9) < 4096, "the legal region falls below 24 bits"


# Toggle LFSR and fill


def test_toggle_seed():
    rng = np.random.default_rng(2)
    for width in (16, 31, 64):
        for _ in range(20):
            seed = int(rng.integers(0, 1 << 62)) % (1 << width)
            t = ring.toggle_seed(seed, width)
            for i in range(1, width):
                assert (t >> i) & 1 == (seed >> (width - 1 - i)) & 1
            assert t & 1 == 1


def test_take_bits():
    rng = np.random.default_rng(9)
    for width, chains in ((16, 40), (32, 64), (33, 512), (64, 100)):
        states = [int(v) % (1 << width) for v in rng.integers(0, 1 << 63, 30, dtype=np.int64)]
        for fill in range(1, 5):
            take = ring.take_bits(states, width, fill, chains)
            for n, state in enumerate(states):
                for c in range(chains):
                    expected = all((state >> ((c + i * (width // 4)) % width)) & 1
                                   for i in range(fill))
                    assert take[n, c] == expected


def test_take_probability():
    width = 32
    states, _ = ring.run_states(0xC0FFEE, 1 << 14, width, ring.poly_mask(width))
    for fill, expected in ((1, 1 / 2), (2, 1 / 4), (3, 1 / 8), (4, 1 / 16)):
        rate = ring.take_bits(states, width, fill, 64).mean()
        progress(f"fill {fill}: take rate {rate:.4f}")
        assert abs(rate - expected) < 0.2 * expected


# Injection, decompressor and mask LFSR


def test_injection_points():
    for width in (16, 32, 64):
        for n in range(1, 17):
            stages = [ring.injection_stage(k, n, width) for k in range(n)]
            assert stages == [((2 * k + 1) * width) // (2 * n) for k in range(n)]
            assert len(set(stages)) == n and max(stages) < width
    assert [ring.injection_stage(k, 4, 32) for k in range(4)] == [4, 12, 20, 28]


def test_topup_decompressor_is_linear():
    width, channels, init, length = 32, 4, 8, 16
    poly = ring.poly_mask(width)
    rng = np.random.default_rng(4)
    a = [int(v) for v in rng.integers(0, 16, init + length)]
    b = [int(v) for v in rng.integers(0, 16, init + length)]
    sa, ma = ring.topup_states(a, init, length, width, poly, channels)
    sb, mb = ring.topup_states(b, init, length, width, poly, channels)
    sx, mx = ring.topup_states([x ^ y for x, y in zip(a, b)], init, length, width, poly, channels)
    assert sx == [x ^ y for x, y in zip(sa, sb)] and mx == ma ^ mb
    zero, mask_seed = ring.topup_states([0] * (init + length), init, length, width, poly, channels)
    assert set(zero) == {0} and mask_seed == 0

    # One bit on channel 2 in the last INIT word lands on stage 20 of S(0)
    words = [0] * (init + length)
    words[init - 1] = 1 << 2
    states, _ = ring.topup_states(words, init, length, width, poly, channels)
    assert states[0] == 1 << 20


def test_mask_lfsr():
    width = 32
    poly = ring.poly_mask(width)
    states = ring.mask_states(0xBEEF, 64, width, poly)
    assert states[0] == 0xBEEF and states[5] == ring.run_states(0xBEEF, 6, width, poly)[0][5]
    enables = ring.mask_enables(states, width, [3, 40, 70], topup=False)
    assert np.flatnonzero(enables).tolist() == [3, 40]
    topup = ring.mask_enables(states, width, [], topup=True)
    expected = [int(s >> 29 == 7) for s in states]
    assert topup.tolist() == expected
