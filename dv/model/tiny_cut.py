# Stand-in CUT for model tests

import numpy as np

X = 2


class TinyCut:
    """Cells of the pulsed domains take value XOR left neighbour XOR 1.

    The left neighbour of a cell is the previous cell in chain-major order, wrapping
    from the first cell to the last, so every capture mixes chains. Control point j
    inverts the capture of chains c with c mod NUM_TP_CTRL equal to j. Cells listed in
    x_cells capture X. In a run of one domain a left neighbour in another domain reads 0
    on either side of the isolated domain's boundary.
    """

    def __init__(self, chain_lengths, chain_domains, x_cells=(), num_tp_ctrl=0):
        self.chain_lengths = np.asarray(chain_lengths, dtype=np.int64)
        self.chain_domains = np.asarray(chain_domains, dtype=np.int64)
        self.num_cells = int(self.chain_lengths.sum())
        self.cell_chain = np.repeat(np.arange(len(self.chain_lengths)), self.chain_lengths)
        self.cell_domain = self.chain_domains[self.cell_chain]
        self.x_cells = np.asarray(sorted(x_cells), dtype=np.int64)
        self.num_tp_ctrl = num_tp_ctrl
        self.calls = []
        self.domains_seen = []

    def capture(self, states, slots, tp_ctrl, tp_obs, domain=None):
        states = np.asarray(states, dtype=np.uint8)
        self.calls.append((states.shape, [set(slot) for slot in slots], tp_ctrl, tp_obs))
        self.domains_seen.append(domain)
        value = states == 1
        known = states != X
        if self.num_tp_ctrl:
            invert = ((tp_ctrl >> (self.cell_chain % self.num_tp_ctrl)) & 1).astype(bool)
        else:
            invert = np.zeros(self.num_cells, dtype=bool)
        left = np.roll(np.arange(self.num_cells), 1)
        crossing = np.zeros(self.num_cells, dtype=bool)
        if domain is not None:
            crossing = (self.cell_domain != self.cell_domain[left]) \
                & ((self.cell_domain == domain) | (self.cell_domain[left] == domain))
        for slot in slots:
            update = np.isin(self.cell_domain, sorted(slot))
            left_value = np.where(crossing, False, value[:, left])
            left_known = np.where(crossing, True, known[:, left])
            new_value = value ^ left_value ^ ~invert
            new_known = known & left_known
            if self.x_cells.size:
                new_known[:, self.x_cells] = False
            value = np.where(update, new_value, value)
            known = np.where(update, new_known, known)
        return np.where(known, value.astype(np.uint8), np.uint8(X))
