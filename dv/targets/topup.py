# Top-up patterns for the stuck-at faults that BIST leaves

import multiprocessing
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, field
from typing import List

import numpy as np

from dv.model import cut_sim, regs, solver, timeline
from dv.model.lbist_model import LbistModel
from dv.model.regs import Globals, Session
from dv.targets import atpg
from dv.targets import reference as ref

# One pulse in every loaded domain, all in slot 0, with every test point enabled
TOPUP_TEST_POINTS = "on"
TARGETS_PER_ROUND = 64
RESULT_SEED = 17


def log(message):
    ref.log("topup", message)


def topup_session(words, test_points=TOPUP_TEST_POINTS):
    tp_ctrl, tp_obs = ref.TEST_POINTS[test_points]
    return Session(mode=regs.MODE_TOPUP, domains=ref.LOADED_DOMAINS, patterns=len(words),
                   pulse_start=[0] * 8, pulse_count=[1] * 8, tp_ctrl=tp_ctrl, tp_obs=tp_obs,
                   dynamic_masking=1, channel_words=list(words))


def topup_globals():
    """No static mask, the X cells are masked by each pattern's own mask seed."""
    return Globals(sessions=1, seeds=list(ref.SEED_TABLE), static_mask=0)


def x_cells(params):
    """X cells of the reference CUT as (chain, unload slice) and as global cell indices."""
    lengths = params["chain_lengths"]
    ref_map = cut_sim.ref_cut_map()
    pairs = [(chain, solver.unload_slice_of_cell(chain, position, lengths))
             for chain, positions in enumerate(ref_map["x_cells"]) for position in positions]
    return pairs, cut_sim.ref_x_cells(ref_map)


class CubeSpace:
    """Care-bit equations of every scan cell over the channel words of one top-up load."""

    def __init__(self, params, init=0):
        self.solver = solver.TopUpSolver(params, init)
        lengths = np.asarray(params["chain_lengths"])
        self.cell_chain = np.repeat(np.arange(len(lengths)), lengths)
        offsets = np.concatenate([[0], np.cumsum(lengths)[:-1]])
        self.cell_position = np.arange(len(self.cell_chain)) - offsets[self.cell_chain]
        triples = [(int(c), int(p), 0) for c, p in zip(self.cell_chain, self.cell_position)]
        rows, _ = self.solver.care_equations(care_cells=triples)
        self.rows = self._ints(rows)

        # Select rows of every cell's unload slice, and the rows that mask the X cells
        self.unload = [(int(c), solver.unload_slice_of_cell(int(c), int(p), lengths))
                       for c, p in zip(self.cell_chain, self.cell_position)]
        select, _ = self.solver.unmask_equations(self.unload)
        self.select_rows = self._ints(select)
        self.x_pairs, self.x_indices = x_cells(params)
        x_rows, x_rhs = self.solver.mask_equations(self.x_pairs)
        self.x_equations = list(zip(self._ints(x_rows), (int(v) for v in x_rhs)))

    @staticmethod
    def _ints(rows):
        packed = np.packbits(rows, axis=1, bitorder="little")
        return [int.from_bytes(row.tobytes(), "little") for row in packed]

    def care_cells(self, cube):
        return [(int(self.cell_chain[cell]), int(self.cell_position[cell]), int(value))
                for cell, value in sorted(cube.items())]


class PatternCubes:
    """Merged cubes of one top-up pattern, kept in row echelon form over GF(2)."""

    def __init__(self, space):
        self.space = space
        self.pivots = {}
        self.cube = {}
        self.observe = set()
        self.targets = []
        for row, rhs in space.x_equations:
            if not self._reduce(self.pivots, row, rhs):
                raise solver.Unsolvable("X cell mask", len(space.x_equations), len(self.pivots),
                                        space.solver.variables)

    @staticmethod
    def _reduce(pivots, row, rhs):
        while row:
            top = row.bit_length() - 1
            if top not in pivots:
                pivots[top] = (row, rhs)
                return True
            other, other_rhs = pivots[top]
            row ^= other
            rhs ^= other_rhs
        return rhs == 0

    def add(self, cube, observe, target):
        """Merge cube and keep its observing cell unmasked, if that still encodes."""
        if any(self.cube.get(cell, value) != value for cell, value in cube.items()):
            return False
        pivots = dict(self.pivots)
        for cell, value in cube.items():
            if cell not in self.cube and not self._reduce(pivots, self.space.rows[cell], value):
                return False
        if observe not in self.observe and \
                not self._reduce(pivots, self.space.select_rows[observe], 0):
            return False
        self.pivots = pivots
        self.cube.update(cube)
        self.observe.add(observe)
        self.targets.append(target)
        return True


@dataclass
class TopUpResult:
    words: List[List[int]] = field(default_factory=list)
    mask_seeds: List[int] = field(default_factory=list)
    cubes_used: List[dict] = field(default_factory=list)
    status: dict = field(default_factory=dict)
    cubes: int = 0
    care_bits: List[int] = field(default_factory=list)
    not_encoded: int = 0
    unconfirmed: int = 0
    care_mismatches: int = 0
    masked_observers: int = 0
    masked_fraction: List[float] = field(default_factory=list)
    detected: np.ndarray = None
    seconds: float = 0.0


def expand(reference, words):
    """Loaded states and observed cells of top-up patterns, from the model.

    The loads come from the model's decompressor and the observed cells from its
    dynamic mask of each pattern's unload.
    """
    model = LbistModel(reference.params, modes=(regs.MODE_BIST, regs.MODE_TOPUP))
    s = topup_session(words)
    count = len(words)
    slices, _ = model.load_slices(topup_globals(), s)
    seeds = model.mask_seeds(topup_globals(), s, count + 1)
    masked = model.unload_masks(topup_globals(), s, seeds[1:])
    cells = model.unload_cell
    observed = np.ones((count, model.num_cells), dtype=bool)
    t, chain = np.nonzero(cells >= 0)
    observed[:, cells[t, chain]] = ~masked[:, t, chain]
    return model.loaded_states(slices)[:count], observed, s


# Set in the parent before the workers fork, so they share it
_shared = {}


def _cubes(pairs):
    frame = _shared["frame"]
    return [frame.generate(site, kind) for site, kind in pairs]


def generate(reference, fault_site, fault_kind, limit_seconds=None, seed=RESULT_SEED,
             workers=2):
    """Cubes, merged patterns and their detections for the given stuck-at faults."""
    started = time.time()
    fault_sim = reference.cut.sim.fault_sim()
    tp_ctrl, tp_obs = ref.TEST_POINTS[TOPUP_TEST_POINTS]
    space = CubeSpace(reference.params)
    candidates = np.ones(reference.model.num_cells, dtype=bool)
    candidates[space.x_indices] = False
    frame = atpg.frame_of(fault_sim, tp_ctrl, tp_obs, candidates)
    rng = np.random.default_rng(seed)
    result = TopUpResult(detected=np.zeros(len(fault_site), dtype=bool))
    status = np.full(len(fault_site), "", dtype=object)
    order = rng.permutation(len(fault_site))
    position = 0
    log(f"{len(fault_site)} stuck-at faults to target, {space.solver.variables} channel bits "
        f"per pattern")

    context = multiprocessing.get_context("fork")
    _shared["frame"] = frame
    pool = ProcessPoolExecutor(max_workers=workers, mp_context=context)
    while position < len(order):
        if limit_seconds is not None and time.time() - started > limit_seconds:
            log(f"time limit of {limit_seconds} s reached, {len(order) - position} faults "
                f"not targeted")
            break

        # Generate cubes for the next open faults, split across the workers
        targets = []
        while len(targets) < TARGETS_PER_ROUND * workers and position < len(order):
            fault = order[position]
            position += 1
            if not result.detected[fault] and not status[fault]:
                targets.append(fault)
        pairs = [(int(fault_site[f]), int(fault_kind[f])) for f in targets]
        futures = [pool.submit(_cubes, pairs[i::workers]) for i in range(workers)]
        cubes = [None] * len(targets)
        for i, future in enumerate(futures):
            cubes[i::workers] = future.result()

        # Merge each cube into the first pattern that takes it
        patterns = []
        for fault, cube in zip(targets, cubes):
            status[fault] = cube.status
            if cube.status != atpg.DETECTED:
                continue
            result.cubes += 1
            if not cube.sure:
                result.unconfirmed += 1
            for pattern in patterns:
                if pattern.add(cube.cube, cube.observe, fault):
                    break
            else:
                pattern = PatternCubes(space)
                if pattern.add(cube.cube, cube.observe, fault):
                    patterns.append(pattern)
                else:
                    result.not_encoded += 1
                    status[fault] = "not encoded"
        if not patterns:
            continue

        # Encode each pattern with the seed solver
        words = []
        seeds = []
        kept = []
        for pattern in patterns:
            care = space.care_cells(pattern.cube)
            keep = [space.unload[cell] for cell in sorted(pattern.observe)]
            try:
                solution = space.solver.solve(care_cells=care, x_cells=space.x_pairs,
                                              unmasked=keep, rng=rng)
            except solver.Unsolvable:
                result.not_encoded += len(pattern.targets)
                for fault in pattern.targets:
                    status[fault] = "not encoded"
                continue
            words.append(solution.words)
            seeds.append(solution.mask_seed)
            kept.append(pattern)
            result.care_bits.append(len(care))
        if not words:
            continue

        # Expand through the decompressor and check every care bit
        loads, observed, s = expand(reference, words)
        if observed[:, space.x_indices].any():
            raise RuntimeError("a top-up pattern leaves an X cell unmasked")
        for index, pattern in enumerate(kept):
            for cell, value in pattern.cube.items():
                if loads[index, cell] != value:
                    result.care_mismatches += 1
            result.masked_observers += int((~observed[index, sorted(pattern.observe)]).sum())
        result.masked_fraction.append(1.0 - observed.mean())

        # Fault-simulate against every fault still open
        open_faults = np.flatnonzero(~result.detected)
        report = fault_sim.run(loads, timeline.capture_slots(s), observed,
                               s.tp_ctrl, s.tp_obs, faults=(fault_site[open_faults],
                                                            fault_kind[open_faults]),
                               screen=len(loads))
        result.detected[open_faults[report["detected"]]] = True
        result.words += words
        result.mask_seeds += seeds
        result.cubes_used += [dict(pattern.cube) for pattern in kept]
        for pattern in kept:
            for fault in pattern.targets:
                if not result.detected[fault]:
                    status[fault] = "missed"
        log(f"{position} of {len(order)} faults visited, {len(result.words)} patterns, "
            f"{int(result.detected.sum())} detected, {time.time() - started:.0f} s")

    pool.shutdown()
    result.status = {name: int(np.sum(status == name)) for name in
                     (atpg.DETECTED, atpg.UNTESTABLE, atpg.UNOBSERVABLE, atpg.ABORTED,
                      "not encoded", "missed")}
    result.untestable = np.flatnonzero(status == atpg.UNTESTABLE)
    result.unobservable = np.flatnonzero(status == atpg.UNOBSERVABLE)
    result.space = space
    result.seconds = time.time() - started
    return result
