# Allocation rule against an optimal allocation on 8 rows of 8 bits

import itertools
import os
from math import comb

import pytest

from dv.model.mbist_bira import BiraModel

ROWS = 8
BITS = 8
FULL_ROW = (1 << BITS) - 1
SPARE_MIXES = [(1, 1), (1, 2), (2, 1)]

# The full sets run when set, smaller sets of the same families otherwise
EXHAUSTIVE = bool(os.environ.get("BDF_MBIST_EXHAUSTIVE"))
MAX_CELLS = 5 if EXHAUSTIVE else 4
MAX_LINES = 4 if EXHAUSTIVE else 3
MAX_EXTRA_CELLS = 2 if EXHAUSTIVE else 1

# Mixes at which the rule repairs every repairable map of a family
COMPLETE = {"cells": [(1, 1)], "lines": SPARE_MIXES}


def progress(message):
    print(f"[test_mbist_allocation] {message}", flush=True)


def popcount(value):
    return bin(value).count("1")


MASKS_BY_COUNT = {count: [mask for mask in range(1, FULL_ROW + 1) if popcount(mask) == count]
                  for count in range(1, BITS + 1)}


def optimal(masks, spare_rows, spare_cols):
    """Brute force: some rows, at most spare_rows of them, leave at most spare_cols bits."""
    rows = range(len(masks))
    for count in range(min(spare_rows, len(masks)) + 1):
        for chosen in itertools.combinations(rows, count):
            left = 0
            for row in rows:
                if row not in chosen:
                    left |= masks[row]
            if popcount(left) <= spare_cols:
                return True
    return False


def rule(masks, spare_rows, spare_cols):
    """Run the failing rows in address order through the allocation rule. The rows of a
    repair that it reports must cover every failing cell. Returns whether it repairs and
    whether it overflowed before the end-of-pass resolution."""
    bira = BiraModel(spare_rows, spare_cols)
    for row, mask in enumerate(masks):
        bira.fail(row, mask)
    early = bira.overflow
    bira.resolve()
    if bira.overflow:
        return False, early
    columns = 0
    for bit in bira.col_spares:
        if bit is not None:
            columns |= 1 << bit
    for row, mask in enumerate(masks):
        assert row in bira.row_spares or mask & ~columns == 0, \
            f"rule reports a repair that leaves row {row} failing: {masks}"
    return True, early


def cell_sequences(max_cells):
    """Failing rows of every map with 1 to max_cells failing cells, as the masks of the
    failing rows in address order. Each sequence of k rows stands for C(8, k) maps."""
    for cells in range(1, max_cells + 1):
        for parts in range(1, min(cells, ROWS) + 1):
            for sizes in compositions(cells, parts):
                if max(sizes) > BITS:
                    continue
                for masks in itertools.product(*(MASKS_BY_COUNT[size] for size in sizes)):
                    yield masks, comb(ROWS, parts)


def compositions(total, parts):
    if parts == 1:
        yield (total,)
        return
    for first in range(1, total - parts + 2):
        for rest in compositions(total - first, parts - 1):
            yield (first,) + rest


def line_maps(max_lines, max_extra_cells):
    """Every map of whole failing rows and columns, at most max_lines of them, with up to
    max_extra_cells further single cells, as failing-row masks in address order."""
    cells = [(row, bit) for row in range(ROWS) for bit in range(BITS)]
    for line_count in range(1, max_lines + 1):
        for row_count in range(line_count + 1):
            for rows in itertools.combinations(range(ROWS), row_count):
                for bits in itertools.combinations(range(BITS), line_count - row_count):
                    column_mask = sum(1 << bit for bit in bits)
                    for extra_count in range(max_extra_cells + 1):
                        for extra in itertools.combinations(cells, extra_count):
                            masks = [FULL_ROW if row in rows else column_mask for row in range(ROWS)]
                            for row, bit in extra:
                                masks[row] |= 1 << bit
                            yield tuple(mask for mask in masks if mask)


def compare(maps, spare_rows, spare_cols):
    """Maps tried, maps the optimum repairs, shortfalls with their sequences."""
    cache = {}
    tried = repairable = 0
    shortfalls = {}
    for masks, weight in maps:
        if masks not in cache:
            best = optimal(masks, spare_rows, spare_cols)
            ours, early = rule(masks, spare_rows, spare_cols)
            assert best or not ours, f"rule repairs a map the optimum cannot: {masks}"
            assert not (best and early), \
                f"a repairable map overflows before the end of the pass: {describe(masks)}"
            cache[masks] = (best, ours)
        best, ours = cache[masks]
        tried += weight
        repairable += weight if best else 0
        if best and not ours:
            shortfalls[masks] = shortfalls.get(masks, 0) + weight
    return tried, repairable, shortfalls


def describe(masks):
    return "; ".join(f"row {row}: bits {[bit for bit in range(BITS) if mask >> bit & 1]}"
                     for row, mask in enumerate(masks))


def smallest(shortfalls, count=3):
    order = sorted(shortfalls, key=lambda masks: (sum(map(popcount, masks)), len(masks), masks))
    return order[:count]


@pytest.mark.parametrize("spare_rows,spare_cols", SPARE_MIXES,
                         ids=[f"{r}row_{c}col" for r, c in SPARE_MIXES])
def test_cell_maps(spare_rows, spare_cols):
    tried, repairable, shortfalls = compare(cell_sequences(MAX_CELLS), spare_rows, spare_cols)
    missed = sum(shortfalls.values())
    progress(f"{spare_rows} row {spare_cols} column, 1 to {MAX_CELLS} failing cells: {tried} maps, "
             f"{repairable} repairable, {missed} shortfalls")
    for masks in smallest(shortfalls):
        progress(f"  shortfall: {describe(masks)}")
    record(f"cells_{spare_rows}_{spare_cols}", tried, repairable, shortfalls)
    assert tried == sum(comb(ROWS * BITS, cells) for cells in range(1, MAX_CELLS + 1))
    assert repairable > 0
    if (spare_rows, spare_cols) in COMPLETE["cells"]:
        assert missed == 0


@pytest.mark.parametrize("spare_rows,spare_cols", SPARE_MIXES,
                         ids=[f"{r}row_{c}col" for r, c in SPARE_MIXES])
def test_line_maps(spare_rows, spare_cols):
    maps = ((masks, 1) for masks in line_maps(MAX_LINES, MAX_EXTRA_CELLS))
    tried, repairable, shortfalls = compare(maps, spare_rows, spare_cols)
    missed = sum(shortfalls.values())
    progress(f"{spare_rows} row {spare_cols} column, up to {MAX_LINES} whole rows and columns "
             f"with up to {MAX_EXTRA_CELLS} cells: {tried} maps, {repairable} repairable, "
             f"{missed} shortfalls")
    for masks in smallest(shortfalls):
        progress(f"  shortfall: {describe(masks)}")
    record(f"lines_{spare_rows}_{spare_cols}", tried, repairable, shortfalls)
    assert repairable > 0
    if (spare_rows, spare_cols) in COMPLETE["lines"]:
        assert missed == 0


def record(name, tried, repairable, shortfalls):
    folder = os.environ.get("BDF_BUILD_DIR")
    if not folder:
        return
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, f"allocation_{name}.txt"), "w") as handle:
        handle.write(f"maps {tried}, repairable {repairable}, shortfalls {sum(shortfalls.values())}\n")
        for masks in smallest(shortfalls, len(shortfalls)):
            handle.write(f"{shortfalls[masks]} maps: {describe(masks)}\n")

