# GF(2) seed solver

from dataclasses import dataclass
from typing import List

import galois
import numpy as np

from . import ring, timeline

GF2 = galois.GF(2)


class Unsolvable(ValueError):
    """The equations of a cube or a mask contradict each other."""

    def __init__(self, what, equations, rank, variables):
        self.equations = equations
        self.rank = rank
        self.variables = variables
        super().__init__(f"{what}: {equations} equations of rank {rank} in {variables} "
                         "variables have no solution")


# Matrices of the specification


def transition_matrix(width):
    """Companion matrix of the ring polynomial, column i being the step of unit vector i."""
    poly = ring.poly_mask(width)
    matrix = np.zeros((width, width), dtype=np.uint8)
    for i in range(1, width):
        matrix[i, i - 1] = 1
    matrix[:, width - 1] = [(poly >> i) & 1 for i in range(width)]
    return matrix


def tap_matrix(width, num_chains):
    """Row c holds the phase shifter taps of chain c."""
    taps = ring.ps_taps(width, num_chains)
    return np.array([[(tap >> i) & 1 for i in range(width)] for tap in taps], dtype=np.uint8)


def injection_matrix(width, num_channels):
    """Column k puts channel k on stage floor((2k+1) * W / (2n))."""
    matrix = np.zeros((width, num_channels), dtype=np.uint8)
    for channel in range(num_channels):
        matrix[(2 * channel + 1) * width // (2 * num_channels), channel] = 1
    return matrix


def bits_to_int(bits):
    return sum(int(bit) << i for i, bit in enumerate(bits))


# Linear systems


def solve_system(rows, rhs, variables, rng=None, what="system"):
    """One solution of rows @ x = rhs over GF(2), with free variables random or zero.

    Returns (x, rank). Raises Unsolvable when the system is inconsistent.
    """
    rows = np.asarray(rows, dtype=np.uint8).reshape(-1, variables)
    rhs = np.asarray(rhs, dtype=np.uint8).reshape(-1)
    values = np.zeros(variables, dtype=np.int64)
    if rng is not None:
        values[:] = rng.integers(0, 2, variables)
    if not rows.shape[0]:
        return values.astype(np.uint8), 0

    # Reduce the left-hand side only, so a contradiction shows as a zero row with a one
    system = GF2(np.column_stack([rows, rhs]))
    reduced = system.row_reduce(ncols=variables).view(np.ndarray).astype(np.int64)
    left, right = reduced[:, :variables], reduced[:, variables]
    has_pivot = left.any(axis=1)
    rank = int(has_pivot.sum())
    if right[~has_pivot].any():
        raise Unsolvable(what, rows.shape[0], rank, variables)

    # Back-substitute the pivots from the chosen free variables
    pivots = left[has_pivot].argmax(axis=1)
    values[pivots] = 0
    values[pivots] = (right[has_pivot] + left[has_pivot] @ values) % 2

    # Verify against the original equations
    if np.any((rows.astype(np.int64) @ values) % 2 != rhs):
        raise RuntimeError(f"{what}: the reduced system gave a wrong solution")
    return values.astype(np.uint8), rank


def slice_of_cell(chain, cell, length, chain_lengths=None):
    """Load slice held by a cell after a full load."""
    if chain_lengths is not None and not 0 <= cell < chain_lengths[chain]:
        raise ValueError(f"chain {chain} has no cell {cell}")
    return length - 1 - cell


def unload_slice_of_cell(chain, cell, chain_lengths):
    """Unload slice that carries a captured cell."""
    if not 0 <= cell < chain_lengths[chain]:
        raise ValueError(f"chain {chain} has no cell {cell}")
    return int(chain_lengths[chain]) - 1 - cell


# BIST mask seeds


class MaskSolver:
    """Mask LFSR seeds M(0) that select given chains in given unload slices."""

    def __init__(self, params):
        self.width = params["PRPG_WIDTH"]
        self.length = params["MAX_CHAIN_LEN"]
        self.num_chains = params["NUM_CHAINS"]
        self.transition = transition_matrix(self.width)
        self.taps = tap_matrix(self.width, self.num_chains)
        self.powers = [np.eye(self.width, dtype=np.uint8)]

    def power(self, steps):
        """A^steps, the map from M(0) to M(steps)."""
        while len(self.powers) <= steps:
            self.powers.append((self.transition @ self.powers[-1]) % 2)
        return self.powers[steps]

    def select_row(self, chain, slice_index):
        """sel(chain, slice_index) as a row over the bits of M(0)."""
        return (self.taps[chain] @ self.power(slice_index)) % 2

    def _check(self, cells):
        for chain, slice_index in cells:
            if not 0 <= chain < self.num_chains or not 0 <= slice_index < self.length:
                raise ValueError(f"cell ({chain}, {slice_index}) is outside the chains")

    def seed(self, x_cells, xslices, unmasked=(), rng=None):
        """Seed with sel = 1 on every X cell and sel = 0 on every unmasked cell.

        Cells are (chain, unload slice). Every X cell must lie in a listed X slice,
        because nothing else enables the mask in a BIST session.
        """
        listed = set(index for index in xslices if index is not None)
        self._check(list(x_cells) + list(unmasked))
        outside = [cell for cell in x_cells if cell[1] not in listed]
        if outside:
            raise ValueError(f"X cells {outside[:4]} lie in slices outside the X slice list")
        rows = [self.select_row(c, t) for c, t in x_cells]
        rows += [self.select_row(c, t) for c, t in unmasked]
        rhs = [1] * len(x_cells) + [0] * len(unmasked)
        values, _ = solve_system(rows, rhs, self.width, rng, "mask seed")
        return bits_to_int(values)


def mask_seed(params, x_cells, xslices, unmasked=(), rng=None):
    """Shorthand for MaskSolver(params).seed(...)."""
    return MaskSolver(params).seed(x_cells, xslices, unmasked, rng)


# Top-up channel words


@dataclass
class TopUpSolution:
    words: List[int]
    mask_seed: int
    rank: int
    equations: int


class TopUpSolver:
    """Channel words of one top-up load that meet a cube and mask the X of its response."""

    def __init__(self, params, init=0, div=2):
        self.width = W = params["PRPG_WIDTH"]
        self.length = L = params["MAX_CHAIN_LEN"]
        self.num_chains = params["NUM_CHAINS"]
        self.num_channels = n = params["NUM_CHANNELS"]
        self.chain_lengths = params.get("chain_lengths")
        self.init = timeline.init_eff(init, W, n, div)
        self.num_words = self.init + L
        self.variables = V = self.num_words * n
        self.transition = transition_matrix(W)
        self.taps = tap_matrix(W, self.num_chains)
        injection = injection_matrix(W, n)

        # Follow the ring symbolically from the cleared state, one word per step
        maps = np.zeros((L + 1, W, V), dtype=np.uint8)
        state = np.zeros((W, V), dtype=np.uint8)
        for word in range(self.num_words):
            if word >= self.init:
                maps[word - self.init] = state
            state = (self.transition @ state) % 2
            state[:, word * n:(word + 1) * n] ^= injection
        maps[L] = state
        self.state_maps = maps
        self._mask_maps = None

    @property
    def mask_maps(self):
        """Maps from the channel words to M(t) of the unload that this load's seed serves."""
        if self._mask_maps is None:
            maps = np.zeros((self.length, self.width, self.variables), dtype=np.uint8)
            state = self.state_maps[self.length]
            for t in range(self.length):
                maps[t] = state
                state = (self.transition @ state) % 2
            self._mask_maps = maps
        return self._mask_maps

    def care_equations(self, care_cells=(), care_slices=()):
        """Rows and right-hand side of care bits (chain, cell, value) and (chain, slice, value)."""
        triples = [(c, slice_of_cell(c, cell, self.length, self.chain_lengths), v)
                   for c, cell, v in care_cells]
        triples += list(care_slices)
        if not triples:
            return np.zeros((0, self.variables), dtype=np.uint8), np.zeros(0, dtype=np.uint8)
        chains, slices, values = (np.array(column, dtype=np.int64) for column in zip(*triples))
        if chains.min() < 0 or chains.max() >= self.num_chains or slices.min() < 0 \
                or slices.max() >= self.length:
            raise ValueError("a care bit lies outside the chains")
        rows = np.einsum("nw,nwv->nv", self.taps[chains].astype(np.int64),
                         self.state_maps[slices].astype(np.int64)) % 2
        return rows.astype(np.uint8), (values & 1).astype(np.uint8)

    def mask_equations(self, x_cells, xslices=()):
        """Rows that mask X cells (chain, unload slice) of this pattern's response.

        A cell in a listed X slice needs sel = 1 only. Elsewhere the three top bits of
        M(t) must also be 1 to raise the enable.
        """
        listed = set(index for index in xslices if index is not None)
        rows = []
        for chain, t in x_cells:
            if not 0 <= chain < self.num_chains or not 0 <= t < self.length:
                raise ValueError(f"X cell ({chain}, {t}) is outside the chains")
            mask_map = self.mask_maps[t].astype(np.int64)
            rows.append((self.taps[chain].astype(np.int64) @ mask_map) % 2)
            if t not in listed:
                rows += [mask_map[self.width - k] for k in (1, 2, 3)]
        rows = np.array(rows, dtype=np.uint8).reshape(-1, self.variables)
        return rows, np.ones(rows.shape[0], dtype=np.uint8)

    def words_of(self, values):
        n = self.num_channels
        return [bits_to_int(values[k * n:(k + 1) * n]) for k in range(self.num_words)]

    def mask_seed_of(self, values):
        return bits_to_int((self.state_maps[self.length].astype(np.int64) @ values) % 2)

    def unmask_equations(self, cells):
        """Rows that keep cells (chain, unload slice) of this pattern's response unmasked."""
        rows = []
        for chain, t in cells:
            if not 0 <= chain < self.num_chains or not 0 <= t < self.length:
                raise ValueError(f"cell ({chain}, {t}) is outside the chains")
            rows.append((self.taps[chain].astype(np.int64) @ self.mask_maps[t]) % 2)
        rows = np.array(rows, dtype=np.uint8).reshape(-1, self.variables)
        return rows, np.zeros(rows.shape[0], dtype=np.uint8)

    def solve(self, care_cells=(), care_slices=(), x_cells=(), xslices=(), rng=None,
              unmasked=()):
        """Channel words of one load, INIT words first, as a TopUpSolution.

        unmasked lists cells (chain, unload slice) whose select bit must be 0, so that
        dynamic masking never hides them.
        """
        care_rows, care_rhs = self.care_equations(care_cells, care_slices)
        mask_rows, mask_rhs = self.mask_equations(x_cells, xslices)
        keep_rows, keep_rhs = self.unmask_equations(unmasked)
        rows = np.concatenate([care_rows, mask_rows, keep_rows])
        rhs = np.concatenate([care_rhs, mask_rhs, keep_rhs])
        values, rank = solve_system(rows, rhs, self.variables, rng, "top-up cube")
        return TopUpSolution(self.words_of(values), self.mask_seed_of(values.astype(np.int64)),
                             rank, rows.shape[0])
