# Reference configuration for the target measurements

import time

import numpy as np

from dv.model.adapters import RefCutAdapter
from dv.model.lbist_model import LbistModel
from dv.model.regs import FILL_HOLD, Globals, Session

REFERENCE_PARAMS = dict(
    NUM_CHAINS=64, MAX_CHAIN_LEN=128, NUM_CHANNELS=4, NUM_DOMAINS=4, PRPG_WIDTH=32,
    MISR_WIDTH=32, NUM_SESSIONS=4, NUM_SEEDS=8, GOLDEN_DEPTH=32, NUM_TP_CTRL=16, NUM_TP_OBS=16,
)

SEED_TABLE = [0x863D74B9, 0x5089CD87, 0xC48F19A0, 0xF088E73E,
              0xC8BB5319, 0x789D7E61, 0x9FD975BF, 0x1CE43570]

# Domains 0 to 2 carry cells, domain 3 is empty
LOADED_DOMAINS = 0b0111

# Capture programs, (START_d, COUNT_d) of domains 0 to 2
PULSE_PROGRAMS = {
    "staggered": ([0, 1, 2], [2, 2, 2]),
    "aligned": ([0, 0, 0], [2, 2, 2]),
    "aligned3": ([0, 0, 0], [3, 3, 3]),
}
HEADLINE_PROGRAM = "aligned3"

TEST_POINTS = {"on": (0xFFFF, 0xFFFF), "off": (0, 0)}
HEADLINE_TEST_POINTS = "on"

FILL_NAMES = {setting: hold or "off" for setting, hold in FILL_HOLD.items()}


def log(tag, message):
    print(f"[{tag}] {message}", flush=True)


def slots_text(program):
    """Capture slots of a program as '{0} {0,1} {1,2} {2}'."""
    starts, counts = PULSE_PROGRAMS[program]
    nslot = max(start + count for start, count in zip(starts, counts))
    slots = [[d for d in range(3) if starts[d] <= k < starts[d] + counts[d]] for k in range(nslot)]
    return " ".join("{" + ",".join(str(d) for d in slot) + "}" for slot in slots)


def session(patterns, reseed, program=HEADLINE_PROGRAM, test_points=HEADLINE_TEST_POINTS,
            fill=0, checkpoint=0):
    starts, counts = PULSE_PROGRAMS[program]
    tp_ctrl, tp_obs = TEST_POINTS[test_points]
    return Session(domains=LOADED_DOMAINS, patterns=patterns, reseed=reseed,
                   checkpoint=checkpoint, fill=fill,
                   pulse_start=starts + [0] * 5, pulse_count=counts + [1] * 5,
                   tp_ctrl=tp_ctrl, tp_obs=tp_obs)


class Reference:
    """The reference CUT netlist and the model of the reference configuration."""

    def __init__(self, x_src=None, batch=8192, tag="targets"):
        started = time.time()
        self.cut = RefCutAdapter(x_src=x_src, batch=batch)
        params = dict(REFERENCE_PARAMS)
        params.update(self.cut.model_params())
        self.params = params
        self.model = LbistModel(params)
        self.static_mask = self.cut.static_mask()
        self.masked_chains = self.cut.x_chains()
        log(tag, f"reference CUT loaded, {self.model.num_cells} cells in {time.time() - started:.0f} s")

    def globals(self, sessions=1):
        return Globals(sessions=sessions, seeds=list(SEED_TABLE), static_mask=self.static_mask)

    def observed_cells(self):
        """Cells outside statically masked chains."""
        lengths = self.model.chain_lengths
        chain_of_cell = np.repeat(np.arange(len(lengths)), lengths)
        return ~np.isin(chain_of_cell, self.masked_chains)

    def masked_fraction(self):
        return 1.0 - self.observed_cells().mean()

    def pattern_loads(self, s):
        """Chain state after the load of each of the session's patterns, filler excluded."""
        slices, _ = self.model.load_slices(self.globals(), s)
        return self.model.loaded_states(slices)[:s.patterns]
