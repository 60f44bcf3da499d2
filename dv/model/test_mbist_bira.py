# Allocation rule tests on hand-worked cases

import pytest

from dv.model.mbist_bira import BiraModel


def progress(message):
    print(f"[test_mbist_bira] {message}", flush=True)


def test_design_review_map_is_repaired():
    # Bit lines 3 and 9 and row 200 of a 256-row, 16-bit memory stuck at 0, seen by the
    # ascending r1 element and then the descending one of March C-
    bira = BiraModel(1, 2)
    for rows in (range(256), reversed(range(256))):
        for row in rows:
            bira.fail(row, 0xFFFF if row == 200 else (1 << 3) | (1 << 9))
        progress(f"after one element: rows {bira.row_spares}, columns {bira.col_spares}")
        assert bira.col_spares == [3, 9]
        assert bira.row_spares == [200]
    bira.resolve()
    assert not bira.overflow
    assert bira.row_spares == [200]
    assert bira.col_spares == [3, 9]
    assert bira.pending == [None, None, None]


def test_design_review_map_row_first():
    # Row 200 failing first spends the row on it, and both bit lines still take columns
    bira = BiraModel(1, 2)
    bira.fail(200, 0xFFFF)
    assert bira.row_spares == [200]
    for row in range(256):
        bira.fail(row, 0xFFFF if row == 200 else 0x0208)
    bira.resolve()
    progress(f"row first: rows {bira.row_spares}, columns {bira.col_spares}")
    assert not bira.overflow
    assert bira.col_spares == [3, 9]


def test_single_fail_stays_pending_until_resolve():
    bira = BiraModel(1, 1)
    bira.fail(5, 0b100)
    assert bira.pending == [(5, 0b100), None]
    assert bira.row_spares == [None] and bira.col_spares == [None]
    bira.resolve()
    assert bira.row_spares == [5]
    assert bira.col_spares == [None]
    assert bira.pending == [None, None]
    assert not bira.overflow


def test_row_must_repair():
    bira = BiraModel(1, 1)
    bira.fail(7, 0b11)
    assert bira.row_spares == [7]
    assert bira.pending == [None, None]
    bira.fail(7, 0b1111)
    assert bira.row_spares == [7] and bira.col_spares == [None]
    assert not bira.overflow


def test_column_must_repair_frees_pending():
    bira = BiraModel(1, 1)
    bira.fail(1, 0b1)
    bira.fail(2, 0b1)
    assert bira.col_spares == [0]
    assert bira.row_spares == [None]
    assert bira.pending == [None, None]
    bira.fail(3, 0b1)
    assert bira.pending == [None, None]


def test_pending_merge_then_row():
    bira = BiraModel(1, 2)
    bira.fail(4, 0b001)
    bira.fail(4, 0b010)
    assert bira.pending == [(4, 0b011), None, None]
    bira.fail(4, 0b100)
    assert bira.row_spares == [4]
    assert bira.pending == [None, None, None]
    assert bira.col_spares == [None, None]


def test_overflow_freezes_analysis():
    bira = BiraModel(0, 1)
    bira.fail(0, 0b11)
    assert bira.overflow
    bira.fail(1, 0b1)
    assert bira.col_spares == [None]
    bira.resolve()
    assert bira.col_spares == [None]
    assert bira.overflow


def test_applied_row_is_kept():
    # A fused repair of row 0x35 followed by a new fail in row 0x80
    bira = BiraModel(1, 1)
    bira.load([0x35], [])
    bira.fail(0x35, 0xFF)
    assert bira.row_spares == [0x35]
    bira.fail(0x80, 0b10)
    assert bira.row_spares == [0x35]
    assert bira.col_spares == [1]
    assert not bira.overflow


def test_applied_spares_with_a_gap():
    bira = BiraModel(2, 2)
    bira.load([None, 9], [None, 6])
    assert bira.rows_left == 1 and bira.cols_left == 1
    bira.fail(9, 0b1)
    bira.fail(3, 1 << 6)
    assert bira.pending == [None] * 6
    bira.fail(4, 0b11)
    assert bira.row_spares == [4, 9]
    bira.fail(5, 0b1)
    assert bira.col_spares == [0, 6]


def test_load_clears_pass_state():
    bira = BiraModel(0, 1)
    bira.fail(0, 0b11)
    assert bira.overflow
    bira.load([], [])
    assert not bira.overflow
    assert bira.col_spares == [None]
    with pytest.raises(ValueError):
        bira.load([1, 2], [])


def test_full_pending_table_overflows():
    bira = BiraModel(1, 1)
    bira.fail(0, 0b001)
    bira.fail(1, 0b010)
    assert not bira.overflow
    bira.fail(2, 0b100)
    assert bira.overflow
    assert bira.pending == [(0, 0b001), (1, 0b010)]


def test_resolve_in_slot_order():
    bira = BiraModel(1, 1)
    bira.fail(0, 0b01)
    bira.fail(1, 0b10)
    bira.resolve()
    assert bira.row_spares == [0]
    assert bira.col_spares == [1]
    assert not bira.overflow


def test_resolve_drops_entries_covered_by_columns():
    # Row 0 and row 1 share bit 1, row 2 fails two bits, so resolution spends the rows
    # on rows 0 and 1 and covers row 2 with columns
    bira = BiraModel(2, 2)
    bira.fail(0, 0b0010)
    bira.fail(1, 0b0010)
    bira.fail(2, 0b1100)
    assert bira.pending[:3] == [(0, 0b0010), (1, 0b0010), (2, 0b1100)]
    bira.resolve()
    assert bira.row_spares == [0, 1]
    assert bira.col_spares == [2, 3]
    assert not bira.overflow


def test_resolve_overflow():
    bira = BiraModel(2, 1)
    for row, bits in ((0, 0b0001), (1, 0b0010), (2, 0b0100), (3, 0b1000)):
        bira.fail(row, bits)
    assert not bira.overflow
    bira.resolve()
    progress(f"resolve overflow: rows {bira.row_spares}, columns {bira.col_spares}")
    assert bira.row_spares == [0, 1]
    assert bira.col_spares == [2]
    assert bira.overflow
    assert bira.pending[3] == (3, 0b1000)


def test_column_strips_every_pending_entry():
    bira = BiraModel(2, 1)
    bira.fail(0, 0b01)
    bira.fail(1, 0b01)
    assert bira.pending[:2] == [(0, 0b01), (1, 0b01)]
    bira.fail(2, 0b11)
    assert bira.row_spares == [2, None]
    bira.fail(3, 0b01)
    assert bira.col_spares == [0]
    assert bira.pending == [None] * 4


def test_no_spare_rows():
    bira = BiraModel(0, 2)
    bira.fail(0, 0b101)
    assert bira.col_spares == [0, 2]
    bira.fail(5, 0b100)
    assert not bira.overflow
    bira.fail(5, 0b1000)
    assert bira.overflow


def test_no_spares_at_all():
    bira = BiraModel(0, 0)
    bira.resolve()
    assert not bira.overflow
    bira.fail(3, 0b1)
    assert bira.overflow


def test_wide_word():
    bira = BiraModel(1, 2)
    bira.fail(10, 1 << 127)
    bira.fail(11, 1 << 127)
    assert bira.col_spares == [127, None]
    bira.fail(12, (1 << 127) | (1 << 64))
    assert bira.pending[0] == (12, 1 << 64)
    bira.fail(13, (1 << 127) | (1 << 64) | (1 << 5))
    assert bira.row_spares == [13]
    assert bira.pending[0] == (12, 1 << 64)
