# Fault classes that each algorithm detects, by fault injection

import os
import random

import numpy as np
import pytest

from dv.model.mbist import (ALGORITHMS, FAILED, PASS_TEST, PASSED, Collar, CollarConfig, READ,
                            WRITE, pass_ops)
from dv.model.mbist_sram import Fault, SramModel

# Run every coupling pair when set, a fixed sample of them otherwise
EXHAUSTIVE = bool(os.environ.get("BDF_MBIST_EXHAUSTIVE"))

GEOMETRIES = [dict(addr_width=4, data_width=4, col_mux=1), dict(addr_width=4, data_width=4, col_mux=2)]
BACKGROUND_NAMES = ("solid", "checkerboard", "row stripe", "column stripe")
COUPLING_SAMPLE = 60


def progress(message):
    print(f"[test_mbist_faults] {message}", flush=True)


def fails(algorithm, background, geometry, faults, initial):
    """Fail count of one test pass over a memory holding the faults."""
    config = CollarConfig(**geometry)
    sram = SramModel(config.addr_width, config.data_width, config.col_mux, faults=faults,
                     initial=initial if initial in (0, 1) else 0,
                     seed=None if initial in (0, 1) else initial)
    collar = Collar(config, sram)
    collar.pass_start(PASS_TEST)
    ops = pass_ops(algorithm, 1 << background, config.depth)

    # Skip the words that behave ideally, as the session model does
    keep = np.flatnonzero(np.isin(ops["addr"], sorted(sram.involved_addresses())))
    for op, address, data, element in zip(ops["op"][keep].tolist(), ops["addr"][keep].tolist(),
                                          ops["data"][keep].tolist(), ops["element"][keep].tolist()):
        collar.access(op, address, data, background, element, PASS_TEST, 0)
    collar.pass_end(PASS_TEST, 0)
    assert collar.status == (FAILED if collar.fail_count else PASSED)
    return collar.fail_count


def cells(geometry):
    rows = 1 << (geometry["addr_width"] - (geometry["col_mux"].bit_length() - 1))
    columns = geometry["data_width"] * geometry["col_mux"]
    return [(row, column) for row in range(rows) for column in range(columns)]


def word_of(geometry, cell):
    row, column = cell
    mux = geometry["col_mux"]
    return row * mux + column % mux


def coupling_pairs(geometry):
    """Aggressor and victim cells in different words."""
    everything = [(a, v) for a in cells(geometry) for v in cells(geometry)
                  if word_of(geometry, a) != word_of(geometry, v)]
    if EXHAUSTIVE:
        return everything
    return random.Random(1687).sample(everything, COUPLING_SAMPLE)


def instances(fault_class, geometry):
    depth = 1 << geometry["addr_width"]
    if fault_class == "stuck-at, stuck row, stuck column":
        rows = 1 << (geometry["addr_width"] - (geometry["col_mux"].bit_length() - 1))
        result = [[Fault("stuck_at", cell=cell, value=v)] for cell in cells(geometry) for v in (0, 1)]
        result += [[Fault("stuck_row", row=r, value=v)] for r in range(rows) for v in (0, 1)]
        result += [[Fault("stuck_column", column=c, value=v)]
                   for c in range(geometry["data_width"] * geometry["col_mux"]) for v in (0, 1)]
        return result
    if fault_class == "address decoder":
        result = [[Fault("decoder_none", address=a, value=v)] for a in range(depth) for v in (0, 1)]
        result += [[Fault("decoder_other", address=a, target=t)]
                   for a in range(depth) for t in range(depth) if a != t]
        result += [[Fault("decoder_multi", address=a, target=t, value=v)]
                   for a in range(depth) for t in range(depth) if a != t for v in (0, 1)]
        return result
    if fault_class == "rising transition":
        return [[Fault("transition_up", cell=cell)] for cell in cells(geometry)]
    if fault_class == "falling transition":
        return [[Fault("transition_down", cell=cell)] for cell in cells(geometry)]
    if fault_class == "deceptive read destructive":
        return [[Fault("read_destructive", cell=cell)] for cell in cells(geometry)]
    pairs = coupling_pairs(geometry)
    if fault_class == "inversion coupling":
        return [[Fault("inversion_coupling", aggressor=a, cell=v, trigger=t)]
                for a, v in pairs for t in (0, 1)]
    kind = "idempotent_coupling" if fault_class == "idempotent coupling" else "state_coupling"
    return [[Fault(kind, aggressor=a, cell=v, trigger=t, value=value)]
            for a, v in pairs for t in (0, 1) for value in (0, 1)]


# Specification table: detected, missed or not claimed per algorithm
CLAIMS = {
    "stuck-at, stuck row, stuck column": ("detected", "detected", "detected"),
    "address decoder": ("solid", "detected", "detected"),
    "rising transition": ("solid", "detected", "detected"),
    "falling transition": ("missed", "detected", "detected"),
    "inversion coupling": (None, "detected", "detected"),
    "idempotent coupling": (None, "detected", "detected"),
    "state coupling": (None, "detected", "detected"),
    "deceptive read destructive": ("missed", "missed", "detected"),
}

# Instance that shows a miss: a cell whose background bit is 0 in every background
MISSED_INSTANCES = {
    "falling transition": ([Fault("transition_down", cell=(0, 0))], 0),
    "deceptive read destructive": ([Fault("read_destructive", cell=(0, 0))], 0),
}



def case_param(fault_class, algorithm, background):
    name = f"{fault_class.split(',')[0].replace(' ', '_')}-{ALGORITHMS[algorithm][0]}-" \
        f"{BACKGROUND_NAMES[background].replace(' ', '_')}"
    return pytest.param(fault_class, algorithm, background, id=name)


CASES = [case_param(fault_class, algorithm, background)
         for fault_class, claims in CLAIMS.items()
         for algorithm in ALGORITHMS for background in range(4)
         if claims[algorithm] is not None]


@pytest.mark.parametrize("fault_class,algorithm,background", CASES)
def test_fault_class_claim(fault_class, algorithm, background):
    claim = CLAIMS[fault_class][algorithm]
    name = f"{fault_class}, {ALGORITHMS[algorithm][0]}, {BACKGROUND_NAMES[background]}"
    if claim == "missed":
        faults, initial = MISSED_INSTANCES[fault_class]
        for geometry in GEOMETRIES:
            assert fails(algorithm, background, geometry, faults, initial) == 0, \
                f"{name}: the listed instance {faults} gives a fail"
        progress(f"{name}: listed instance missed as claimed")
        return
    # Detected with the solid background only: another background misses some instance
    if claim == "solid" and background != 0:
        missed = [(faults, initial) for geometry in GEOMETRIES
                  for faults in instances(fault_class, geometry) for initial in (0, 1, 7)
                  if fails(algorithm, background, geometry, faults, initial) == 0]
        assert missed, f"{name}: every instance detected, but the table says solid only"
        progress(f"{name}: {len(missed)} instances missed, first {missed[0]}")
        return
    tried = 0
    for geometry in GEOMETRIES:
        for faults in instances(fault_class, geometry):
            for initial in (0, 1, 7):
                count = fails(algorithm, background, geometry, faults, initial)
                assert count > 0, f"{name}: {faults} with initial contents {initial} gives no fail"
                tried += 1
    progress(f"{name}: {tried} instances, every one detected")


def test_fault_free_memory_passes():
    for geometry in GEOMETRIES:
        for algorithm in ALGORITHMS:
            for background in range(4):
                assert fails(algorithm, background, geometry, [], 7) == 0
    progress("fault-free memories pass every algorithm at every background")


def test_ops_follow_the_algorithm_table():
    ops = pass_ops(1, 0b0101, 16)
    assert len(ops["op"]) == 2 * 10 * 16
    assert ops["op"][:16].tolist() == [WRITE] * 16
    assert ops["op"][16:20].tolist() == [READ, WRITE, READ, WRITE]
    assert ops["addr"][16:20].tolist() == [0, 0, 1, 1]
    assert ops["addr"][16 + 64:16 + 68].tolist() == [15, 15, 14, 14]
    assert ops["element"][160 - 16:160].tolist() == [5] * 16
    assert set(ops["background"][:160].tolist()) == {0}
    assert set(ops["background"][160:].tolist()) == {2}
