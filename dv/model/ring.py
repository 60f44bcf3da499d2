# Ring generator and phase shifter

import functools
import os
import re
from pathlib import Path

import numpy as np

REPO_ROOT = Path(__file__).resolve().parents[2]

MIN_WIDTH = 16
MAX_WIDTH = 64
TABLE_ENTRIES = 512
SEP_FIELDS = 10


class TableError(RuntimeError):
    """A generated table is missing or cannot be read."""


def include_dir():
    """Folder of the generated tables, BDF_INCLUDE_DIR or rtl/include."""
    folder = os.environ.get("BDF_INCLUDE_DIR")
    return Path(folder) if folder else REPO_ROOT / "rtl" / "include"


def _read_table(name):
    path = include_dir() / name
    if not path.is_file():
        raise TableError(f"{path} does not exist")
    return path.read_text()


# Verilog constants


def verilog_value(expression):
    """Value and width of a sized literal or a concatenation of sized literals."""
    text = re.sub(r"\s+", "", expression)
    items = text[1:-1].split(",") if text.startswith("{") and text.endswith("}") else [text]
    value = 0
    total = 0
    for item in items:
        match = re.fullmatch(r"(\d+)'([hdbo])([0-9a-fA-F_]+)", item)
        if not match:
            raise TableError(f"cannot read the constant {item!r}")
        width = int(match.group(1))
        number = int(match.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)])
        if number >> width:
            raise TableError(f"constant {item!r} does not fit its width")
        value = (value << width) | number
        total += width
    return value, total


def _function_body(text, name):
    match = re.search(r"function\b[^;]*\b" + name + r"\s*;(.*?)endfunction", text, re.DOTALL)
    if not match:
        raise TableError(f"function {name} not found")
    return match.group(1)


def _case_items(body, target):
    """{width: value} of every case item that assigns target."""
    items = {}
    pattern = r"^\s*(\d+)\s*:\s*(?:begin\s*)?" + target + r"\s*=\s*([^;]*);"
    for match in re.finditer(pattern, body, re.MULTILINE | re.DOTALL):
        items[int(match.group(1))] = verilog_value(match.group(2))
    return items


# Polynomial table


@functools.lru_cache(maxsize=None)
def poly_table():
    """Return {width: coefficient mask c} from bdf_poly_table.vh (bit i is c_i)."""
    body = _function_body(_read_table("bdf_poly_table.vh"), "bdf_poly_mask")
    table = {width: value for width, (value, _) in _case_items(body, "bdf_poly_mask").items()}
    missing = [w for w in range(MIN_WIDTH, MAX_WIDTH + 1) if w not in table]
    if missing:
        raise TableError(f"bdf_poly_table.vh has no entry for widths {missing}")
    for width, mask in table.items():
        if mask >> width or not mask & 1:
            raise TableError(f"bdf_poly_table.vh entry {width} is malformed: {mask:#x}")
    return table


def poly_mask(width):
    return poly_table()[width]


# Phase shifter table


@functools.lru_cache(maxsize=None)
def _ps_tables():
    text = _read_table("bdf_ps_table.vh")

    # Entry j of a width sits in bits [64*j +: 64] of its constant
    taps = {}
    for width, (value, total) in _case_items(_function_body(text, "bdf_ps_taps"),
                                             "bdf_ps_taps").items():
        if total != 64 * TABLE_ENTRIES:
            raise TableError(f"bdf_ps_taps width {width} is {total} bits wide")
        entries = [(value >> (64 * j)) & ((1 << 64) - 1) for j in range(TABLE_ENTRIES)]
        for index, entry in enumerate(entries):
            if entry == 0 or entry >> width:
                raise TableError(f"bdf_ps_taps width {width} entry {index} is {entry:#x}")
        taps[width] = entries

    # Field b of a separation row sits where bdf_ps_sep selects it
    body = _function_body(text, "bdf_ps_sep")
    select = re.search(r"row\s*\[\s*(\d+)\s*\*\s*log2_chains\s*\+:\s*(\d+)\s*\]", body)
    if not select or select.group(1) != select.group(2):
        raise TableError("bdf_ps_sep does not select row[N*log2_chains +: N]")
    field_width = int(select.group(1))
    seps = {}
    for width, (value, total) in _case_items(body, "row").items():
        if total != field_width * SEP_FIELDS:
            raise TableError(f"bdf_ps_sep width {width} row is {total} bits wide")
        seps[width] = [(value >> (field_width * b)) & ((1 << field_width) - 1)
                       for b in range(SEP_FIELDS)]

    for width in range(MIN_WIDTH, MAX_WIDTH + 1):
        if width not in taps or width not in seps:
            raise TableError(f"bdf_ps_table.vh has no entry for width {width}")
    return taps, seps


def ps_taps(width, count=TABLE_ENTRIES):
    """First count tap masks of the phase shifter of the given width."""
    if not 1 <= count <= TABLE_ENTRIES:
        raise ValueError(f"phase shifter has {TABLE_ENTRIES} entries, asked for {count}")
    return _ps_tables()[0][width][:count]


def ps_sep(width, log2_chains):
    return _ps_tables()[1][width][log2_chains]


def ceil_log2(value):
    return max(0, (int(value) - 1).bit_length())


def legal_chain_len(width, num_chains):
    """Longest MAX_CHAIN_LEN that the table certifies for this chain count."""
    return ps_sep(width, ceil_log2(num_chains))


# Ring step


def step(state, width, poly, inj=0):
    """One ring step in internal-XOR form, with an optional injection vector."""
    feedback = poly if (state >> (width - 1)) & 1 else 0
    return (((state << 1) & ((1 << width) - 1)) ^ feedback ^ inj)


def run_states(seed, count, width, poly):
    """Return [seed, step(seed), ...] as a list of count ints."""
    mask = (1 << width) - 1
    top = width - 1
    states = []
    append = states.append
    state = seed
    for _ in range(count):
        append(state)
        state = ((state << 1) & mask) ^ (poly if state >> top else 0)
    return states, state


def toggle_seed(seed, width):
    """Toggle LFSR state taken with a ring seed: bits reversed, bit 0 forced to 1."""
    reversed_bits = int(format(seed, f"0{width}b")[::-1], 2)
    return reversed_bits | 1


def injection_stage(channel, num_channels, width):
    return ((2 * channel + 1) * width) // (2 * num_channels)


def injection_vector(word, num_channels, width):
    """Spread a channel word (bit k is channel k) onto its ring stages."""
    vector = 0
    for channel in range(num_channels):
        if (word >> channel) & 1:
            vector ^= 1 << injection_stage(channel, num_channels, width)
    return vector


# Vectorised bit helpers


def state_bits(states, width):
    """[n] uint64 states to an [n, width] uint8 bit array, bit 0 first."""
    states = np.asarray(states, dtype=np.uint64)
    shifts = np.arange(width, dtype=np.uint64)
    return ((states[:, np.newaxis] >> shifts) & np.uint64(1)).astype(np.uint8)


def _byte_tables(masks, width):
    """Parity of every byte value against every mask, per byte of the state."""
    masks = np.asarray(masks, dtype=np.uint64)
    values = np.arange(256, dtype=np.uint64)
    tables = []
    for byte in range((width + 7) // 8):
        part = (masks >> np.uint64(8 * byte)) & np.uint64(0xFF)
        overlap = values[:, np.newaxis] & part[np.newaxis, :]
        parity = np.zeros(overlap.shape, dtype=np.uint8)
        for bit in range(8):
            parity ^= ((overlap >> np.uint64(bit)) & np.uint64(1)).astype(np.uint8)
        tables.append(parity)
    return tables


class PhaseShifter:
    """Parity of each tap mask with a ring state."""

    CHUNK = 1 << 16

    def __init__(self, width, num_outputs):
        self.width = width
        self.taps = ps_taps(width, num_outputs)
        self.num_outputs = num_outputs
        self._tables = _byte_tables(self.taps, width)

    def output(self, state, index):
        return bin(self.taps[index] & state).count("1") & 1

    def outputs(self, states):
        """[n] states to [n, outputs] uint8 phase shifter bits."""
        states = np.ascontiguousarray(np.asarray(states, dtype=np.uint64))
        result = np.empty((states.shape[0], self.num_outputs), dtype=np.uint8)
        raw = states.view(np.uint8).reshape(-1, 8)
        for begin in range(0, states.shape[0], self.CHUNK):
            end = min(begin + self.CHUNK, states.shape[0])
            block = np.zeros((end - begin, self.num_outputs), dtype=np.uint8)
            for byte, table in enumerate(self._tables):
                block ^= table[raw[begin:end, byte]]
            result[begin:end] = block
        return result


# Low-toggle fill


def take_bits(toggle_states, width, fill, num_chains):
    """take(c, t) for every toggle state, [n, chains] of 0/1."""
    states = np.asarray(toggle_states, dtype=np.uint64)
    mask = np.uint64((1 << width) - 1)

    # Bit j of the AND word is the AND over i of bit (j + i * floor(W/4)) mod W
    word = np.full(states.shape, mask, dtype=np.uint64)
    for term in range(fill):
        shift = (term * (width // 4)) % width
        if shift:
            rotated = (states >> np.uint64(shift)) | ((states << np.uint64(width - shift)) & mask)
        else:
            rotated = states
        word &= rotated
    bits = state_bits(word, width)
    return bits[:, np.arange(num_chains) % width]


# Mask LFSR


def mask_states(seed, length, width, poly):
    """M(0) to M(length - 1) of one unload."""
    states, _ = run_states(seed, length, width, poly)
    return states


def mask_enables(states, width, xslices, topup):
    """en(t) for one unload: a listed X slice, or in top-up the AND of the three top bits."""
    enables = np.zeros(len(states), dtype=np.uint8)
    for index in xslices:
        if index < len(states):
            enables[index] = 1
    if topup:
        top = 0b111 << (width - 3)
        for t, state in enumerate(states):
            if state & top == top:
                enables[t] = 1
    return enables


def mask_selects(states, shifter):
    """sel(c, t) for one unload, [length, chains]."""
    return shifter.outputs(states)


# Decompressor


def topup_states(words, init_eff, length, width, poly, num_channels):
    """Ring states S(0..length-1) of a top-up load and its mask seed.

    words holds init_eff + length channel words, bit k of a word being channel k.
    """
    if len(words) != init_eff + length:
        raise ValueError(f"a top-up load takes {init_eff + length} words, got {len(words)}")
    state = 0
    for word in words[:init_eff]:
        state = step(state, width, poly, injection_vector(word, num_channels, width))
    states = []
    for word in words[init_eff:]:
        states.append(state)
        state = step(state, width, poly, injection_vector(word, num_channels, width))
    return states, state
