# Memory BIST spare allocation


def popcount(value):
    return bin(value).count("1")


def bit_list(value):
    bits = []
    index = 0
    while value:
        if value & 1:
            bits.append(index)
        value >>= 1
        index += 1
    return bits


class BiraModel:
    """Allocation rule of a collar, one fail at a time.

    ``row_spares`` and ``col_spares`` hold the row or bit number that each spare
    replaces, or None for a free spare. ``pending`` holds ``(row, bits)`` or None per
    slot of the pending table.
    """

    def __init__(self, spare_rows, spare_cols):
        if not 0 <= spare_rows <= 4 or not 0 <= spare_cols <= 2:
            raise ValueError(f"spares out of range: {spare_rows} rows, {spare_cols} columns")
        self.spare_rows = spare_rows
        self.spare_cols = spare_cols
        self.slots = spare_rows * (spare_cols + 1)
        self.load([], [])

    # Start a test pass from the applied repair

    def load(self, applied_rows, applied_cols):
        """Mark the applied spares as used, index by index.

        A None entry leaves that spare free, so an applied repair whose valid bits
        have gaps can be given as, for example, ``[None, 0x35]``.
        """
        if len(applied_rows) > self.spare_rows or len(applied_cols) > self.spare_cols:
            raise ValueError("more applied spares than the memory has")
        self.row_spares = list(applied_rows) + [None] * (self.spare_rows - len(applied_rows))
        self.col_spares = list(applied_cols) + [None] * (self.spare_cols - len(applied_cols))
        self.pending = [None] * self.slots
        self.overflow = False

    # Derived state

    @property
    def rows_left(self):
        return self.row_spares.count(None)

    @property
    def cols_left(self):
        return self.col_spares.count(None)

    @property
    def covered_rows(self):
        return {row for row in self.row_spares if row is not None}

    @property
    def covered_bits(self):
        mask = 0
        for bit in self.col_spares:
            if bit is not None:
                mask |= 1 << bit
        return mask

    def pending_slot(self, row):
        for slot, entry in enumerate(self.pending):
            if entry is not None and entry[0] == row:
                return slot
        return None

    def repaired(self, row, bit):
        return row in self.covered_rows or bool(self.covered_bits >> bit & 1)

    # Spare allocation

    def take_row(self, row):
        self.row_spares[self.row_spares.index(None)] = row

    def take_columns(self, bits):
        for bit in bit_list(bits):
            self.col_spares[self.col_spares.index(None)] = bit
        for slot, entry in enumerate(self.pending):
            if entry is None:
                continue
            remaining = entry[1] & ~bits
            self.pending[slot] = (entry[0], remaining) if remaining else None

    # One fail

    def fail(self, row, bits):
        if self.overflow:
            return

        # Skip a covered row
        if row in self.covered_rows:
            return

        # Drop bits under spare columns
        uncovered = bits & ~self.covered_bits
        if uncovered == 0:
            return

        # Merge the row's pending bits
        slot = self.pending_slot(row)
        merged = uncovered
        if slot is not None:
            merged |= self.pending[slot][1]

        # Row must-repair
        if popcount(merged) > self.cols_left:
            if self.rows_left == 0:
                self.overflow = True
                return
            self.take_row(row)
            if slot is not None:
                self.pending[slot] = None
            return

        # Column must-repair
        must = 0
        for bit in bit_list(merged):
            others = sum(1 for entry in self.pending
                         if entry is not None and entry[0] != row and entry[1] >> bit & 1)
            if 1 + others > self.rows_left:
                must |= 1 << bit
        if popcount(must) > self.cols_left:
            self.overflow = True
            return
        if must:
            self.take_columns(must)
            merged &= ~must
            slot = self.pending_slot(row)

        # Hold the rest as pending
        if merged == 0:
            return
        if slot is None:
            if None not in self.pending:
                self.overflow = True
                return
            slot = self.pending.index(None)
        self.pending[slot] = (row, merged)

    # End of a test pass with repair

    def resolve(self):
        for slot in range(self.slots):
            if self.overflow:
                return
            entry = self.pending[slot]
            if entry is None:
                continue
            row, bits = entry
            uncovered = bits & ~self.covered_bits
            if row in self.covered_rows or uncovered == 0:
                self.pending[slot] = None
            elif self.rows_left:
                self.take_row(row)
                self.pending[slot] = None
            elif popcount(uncovered) <= self.cols_left:
                self.take_columns(uncovered)
                self.pending[slot] = None
            else:
                self.overflow = True
