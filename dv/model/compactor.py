# Space compactor and MISR

import functools

import numpy as np

from . import ring


@functools.lru_cache(maxsize=None)
def triple_list(width):
    """G(M): (a, b) of every rotation-minimal triple (a, b, M - a - b)."""
    pairs = []
    for a in range(1, width - 1):
        for b in range(1, width - a):
            e = width - a - b
            if a == b == e:
                continue
            if (a, b, e) < (b, e, a) and (a, b, e) < (e, a, b):
                pairs.append((a, b))
    return tuple(pairs)


def max_chains(width):
    return width + width * len(triple_list(width))


def column(chain, width):
    """Sorted MISR input positions fed by a chain."""
    if chain < width:
        return (chain,)
    q, r = divmod(chain - width, width)
    pairs = triple_list(width)
    if q >= len(pairs):
        raise ValueError(f"a {width}-bit MISR has columns for {max_chains(width)} chains")
    a, b = pairs[q]
    return tuple(sorted({r, (r + a) % width, (r + a + b) % width}))


def column_masks(num_chains, width):
    masks = []
    for chain in range(num_chains):
        mask = 0
        for position in column(chain, width):
            mask |= 1 << position
        masks.append(mask)
    return masks


class Compactor:
    """Chains to MISR input words."""

    CHUNK = 1 << 16

    def __init__(self, num_chains, width):
        self.num_chains = num_chains
        self.width = width
        self.masks = column_masks(num_chains, width)

        # Precompute the XOR of the columns behind every byte of chain bits
        padded = self.masks + [0] * (-num_chains % 8)
        self._tables = []
        for byte in range(len(padded) // 8):
            table = np.zeros(256, dtype=np.uint64)
            for value in range(256):
                word = 0
                for bit in range(8):
                    if (value >> bit) & 1:
                        word ^= padded[8 * byte + bit]
                table[value] = word
            self._tables.append(table)

    def inputs(self, bits):
        """[n, chains] of 0/1 to [n] uint64 MISR input words."""
        bits = np.asarray(bits, dtype=np.uint8)
        packed = np.packbits(bits, axis=-1, bitorder="little")
        result = np.zeros(bits.shape[0], dtype=np.uint64)
        for begin in range(0, bits.shape[0], self.CHUNK):
            end = min(begin + self.CHUNK, bits.shape[0])
            word = np.zeros(end - begin, dtype=np.uint64)
            for byte, table in enumerate(self._tables):
                word ^= table[packed[begin:end, byte]]
            result[begin:end] = word
        return result


class Misr:
    """Signature register: multiply by x modulo p(x), then add the input."""

    def __init__(self, width, poly=None):
        self.width = width
        self.poly = ring.poly_mask(width) if poly is None else poly
        self.state = 0

    def clear(self):
        self.state = 0

    def step(self, word):
        self.state = ring.step(self.state, self.width, self.poly, int(word))
        return self.state

    def run(self, words):
        """Step once per input word and return the final state."""
        mask = (1 << self.width) - 1
        top = self.width - 1
        poly = self.poly
        state = self.state
        for word in words:
            state = ((state << 1) & mask) ^ (poly if state >> top else 0) ^ word
        self.state = state
        return state
