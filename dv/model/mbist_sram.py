# Behavioural SRAM with spares and injectable faults

import random
from dataclasses import dataclass
from typing import Optional, Tuple

FAULT_KINDS = (
    "stuck_at", "transition_up", "transition_down", "read_destructive",
    "stuck_row", "stuck_column",
    "decoder_none", "decoder_other", "decoder_multi",
    "inversion_coupling", "idempotent_coupling", "state_coupling",
)


@dataclass(frozen=True)
class Fault:
    """One fault, see the model README for the fields each kind uses.

    Cells are (row, column) of the physical array: rows at or above the memory's rows
    are its spare rows in index order, and bit ``b`` at mux position ``x`` is column
    ``b * COL_MUX + x``, with spare column ``j`` as bit ``DATA_WIDTH + j``.
    """

    kind: str
    cell: Optional[Tuple[int, int]] = None
    aggressor: Optional[Tuple[int, int]] = None
    row: Optional[int] = None
    column: Optional[int] = None
    address: Optional[int] = None
    target: Optional[int] = None
    trigger: int = 1
    value: int = 0


def log2(value):
    return value.bit_length() - 1


class SramModel:
    """Synchronous single-port SRAM at transaction level: one write or read per call.

    ``row_repair`` and ``col_repair`` are the repair inputs, one row or bit number per
    spare, None while its enable is low.
    """

    def __init__(self, addr_width, data_width, col_mux=1, spare_rows=0, spare_cols=0,
                 faults=(), initial=0, seed=None):
        if col_mux not in (1, 2, 4, 8):
            raise ValueError(f"COL_MUX must be 1, 2, 4 or 8, got {col_mux}")
        self.addr_width = addr_width
        self.data_width = data_width
        self.col_mux = col_mux
        self.mux_bits = log2(col_mux)
        self.rows = 1 << (addr_width - self.mux_bits)
        self.spare_rows = spare_rows
        self.spare_cols = spare_cols
        self.array_rows = self.rows + spare_rows
        self.array_bits = data_width + spare_cols
        self.row_repair = [None] * spare_rows
        self.col_repair = [None] * spare_cols

        # Array words, one per physical row and mux position
        word_mask = (1 << self.array_bits) - 1
        if seed is not None:
            generator = random.Random(seed)
            self.words = [[generator.getrandbits(self.array_bits) for _ in range(col_mux)]
                          for _ in range(self.array_rows)]
        else:
            fill = word_mask if initial else 0
            self.words = [[fill] * col_mux for _ in range(self.array_rows)]
        self.faults = list(faults)
        self._index_faults()
        for row in range(self.array_rows):
            for mux in range(col_mux):
                self._enforce((row, mux))

    # Layout

    def row_of(self, address):
        return address >> self.mux_bits

    def mux_of(self, address):
        return address & (self.col_mux - 1)

    def cell_of(self, address, bit):
        """Physical cell of a data bit in the main array."""
        return self.row_of(address), bit * self.col_mux + self.mux_of(address)

    def word_of_cell(self, cell):
        """(array row, mux) word and the array bit that hold a cell."""
        row, column = cell
        if not 0 <= row < self.array_rows or not 0 <= column < self.array_bits * self.col_mux:
            raise ValueError(f"cell {cell} is outside the array")
        return (row, column % self.col_mux), column // self.col_mux

    # Fault tables

    def _index_faults(self):
        self.and_masks = {}
        self.or_masks = {}
        self.up_masks = {}
        self.down_masks = {}
        self.destructive = {}
        self.edge_couplings = {}
        self.state_couplings = []
        self.decoder = {}

        def stick(word, bit, value):
            if value:
                self.or_masks[word] = self.or_masks.get(word, 0) | 1 << bit
            else:
                self.and_masks[word] = self.and_masks.get(word, 0) | 1 << bit

        for fault in self.faults:
            kind = fault.kind
            if kind not in FAULT_KINDS:
                raise ValueError(f"unknown fault kind {kind}")
            if kind == "stuck_at":
                stick(*self.word_of_cell(fault.cell), fault.value)
            elif kind == "stuck_row":
                for column in range(self.array_bits * self.col_mux):
                    stick(*self.word_of_cell((fault.row, column)), fault.value)
            elif kind == "stuck_column":
                for row in range(self.array_rows):
                    stick(*self.word_of_cell((row, fault.column)), fault.value)
            elif kind in ("transition_up", "transition_down", "read_destructive"):
                table = {"transition_up": self.up_masks, "transition_down": self.down_masks,
                         "read_destructive": self.destructive}[kind]
                word, bit = self.word_of_cell(fault.cell)
                table[word] = table.get(word, 0) | 1 << bit
            elif kind in ("inversion_coupling", "idempotent_coupling"):
                word, bit = self.word_of_cell(fault.aggressor)
                victim = self.word_of_cell(fault.cell)
                self.edge_couplings.setdefault(word, []).append((bit, fault, victim))
            elif kind == "state_coupling":
                self.state_couplings.append(
                    (self.word_of_cell(fault.aggressor), fault, self.word_of_cell(fault.cell)))
            else:
                if fault.address in self.decoder:
                    raise ValueError(f"two decoder faults at address {fault.address}")
                self.decoder[fault.address] = fault

        # Stuck-at wins over a stuck-at of the other value set earlier
        for word, mask in self.or_masks.items():
            self.and_masks[word] = self.and_masks.get(word, 0) & ~mask

    def fault_words(self):
        """Array words that a fault can make differ from an ideal memory."""
        words = set()
        for table in (self.and_masks, self.or_masks, self.up_masks, self.down_masks,
                      self.destructive, self.edge_couplings):
            words.update(table)
        for entries in self.edge_couplings.values():
            words.update(victim[0] for _, _, victim in entries)
        for aggressor, _, victim in self.state_couplings:
            words.update((aggressor[0], victim[0]))
        return words

    def involved_addresses(self):
        """Addresses whose accesses can differ from an ideal memory under the present
        repair. Accesses to every other address behave ideally."""
        addresses = set()
        for fault in self.decoder.values():
            addresses.add(fault.address)
            if fault.target is not None:
                addresses.add(fault.target)
        replaced = {}
        for index, row in enumerate(self.row_repair):
            if row is not None and row not in replaced:
                replaced[row] = self.rows + index
        spare_to_row = {array_row: row for row, array_row in replaced.items()}
        for array_row, mux in self.fault_words():
            if array_row < self.rows:
                if array_row in replaced:
                    continue
                row = array_row
            elif array_row in spare_to_row:
                row = spare_to_row[array_row]
            else:
                continue
            addresses.add(row << self.mux_bits | mux)
        return addresses

    # Access path

    def _array_row(self, address):
        row = self.row_of(address)
        for index, replaced in enumerate(self.row_repair):
            if replaced == row:
                return self.rows + index
        return row

    def _bit_map(self):
        """Array bit of each data bit under the column repair, None where it is ideal."""
        mapping = None
        taken = set()
        for index, bit in enumerate(self.col_repair):
            if bit is None or bit >= self.data_width or bit in taken:
                continue
            taken.add(bit)
            if mapping is None:
                mapping = list(range(self.data_width))
            mapping[bit] = self.data_width + index
        return mapping

    def _accessed(self, address):
        """Array words that an address selects."""
        own = (self._array_row(address), self.mux_of(address))
        fault = self.decoder.get(address)
        if fault is None or own[0] >= self.rows:
            return [own]
        target = (self.row_of(fault.target), self.mux_of(fault.target)) \
            if fault.target is not None else None
        if fault.kind == "decoder_none":
            return []
        if fault.kind == "decoder_other":
            return [target]
        return [own, target]

    def _to_array(self, data, old, mapping):
        if mapping is None:
            keep = old & ~((1 << self.data_width) - 1)
            return keep | data
        word = old
        for bit, array_bit in enumerate(mapping):
            word = (word & ~(1 << array_bit)) | ((data >> bit) & 1) << array_bit
        return word

    def _from_array(self, word, mapping):
        if mapping is None:
            return word & ((1 << self.data_width) - 1)
        data = 0
        for bit, array_bit in enumerate(mapping):
            data |= ((word >> array_bit) & 1) << bit
        return data

    def _get(self, word):
        return self.words[word[0]][word[1]]

    def _set(self, word, value):
        self.words[word[0]][word[1]] = value

    def _enforce(self, word):
        value = self._get(word)
        value &= ~self.and_masks.get(word, 0)
        value |= self.or_masks.get(word, 0)
        self._set(word, value)

    def _bit(self, word, bit):
        return (self._get(word) >> bit) & 1

    def _force(self, word, bit, value):
        current = self._get(word)
        self._set(word, (current & ~(1 << bit)) | (value & 1) << bit)
        self._enforce(word)

    # Operations

    def write(self, address, data):
        mapping = self._bit_map()
        for word in self._accessed(address):
            old = self._get(word)
            new = self._to_array(data, old, mapping)

            # Block the transitions that a transition fault forbids
            up = self.up_masks.get(word, 0)
            down = self.down_masks.get(word, 0)
            new &= ~(up & ~old)
            new |= down & old
            self._set(word, new)
            self._enforce(word)
            new = self._get(word)

            # Couple transitions into their victims
            changed = old ^ new
            for bit, fault, (victim, victim_bit) in self.edge_couplings.get(word, ()):
                if not (changed >> bit) & 1 or ((new >> bit) & 1) != fault.trigger:
                    continue
                if fault.kind == "inversion_coupling":
                    self._force(victim, victim_bit, self._bit(victim, victim_bit) ^ 1)
                else:
                    self._force(victim, victim_bit, fault.value)
        self._apply_state_couplings()

    def _apply_state_couplings(self):
        for (aggressor, bit), fault, (victim, victim_bit) in self.state_couplings:
            if self._bit(aggressor, bit) == fault.trigger:
                self._force(victim, victim_bit, fault.value)

    def read(self, address):
        mapping = self._bit_map()
        accessed = self._accessed(address)
        if not accessed:
            fault = self.decoder[address]
            return (1 << self.data_width) - 1 if fault.value else 0
        values = [self._from_array(self._get(word), mapping) for word in accessed]
        data = values[0]
        if len(values) == 2:
            fault = self.decoder[address]
            data = values[0] | values[1] if fault.value else values[0] & values[1]

        # Flip a deceptive read destructive cell after returning its value
        for word in accessed:
            flips = self.destructive.get(word, 0)
            if flips:
                self._set(word, self._get(word) ^ flips)
                self._enforce(word)
        if any(self.destructive.get(word) for word in accessed):
            self._apply_state_couplings()
        return data
