# Reference configuration for the target measurements

import time

import numpy as np

from dv.model import cut_sim, solver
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
    "aligned4": ([0, 0, 0], [4, 4, 4]),
    "reverse": ([2, 1, 0], [2, 2, 2]),
    "cpu_first": ([1, 1, 0], [2, 2, 2]),
    "domain0": ([0, 0, 0], [4, 1, 1]),
    "domain1": ([0, 0, 0], [1, 4, 1]),
    "domain2": ([0, 0, 0], [1, 1, 4]),
}
HEADLINE_PROGRAM = "aligned3"

# Configuration on which the coverage targets are judged, a program or a plan
HEADLINE_CONFIGURATION = "dynamic"

# Programs that pulse only some of the loaded domains
PROGRAM_DOMAINS = {"domain0": 0b001, "domain1": 0b010, "domain2": 0b100}

# Session plans that split the BIST patterns, (program, patterns) per session
PLANS = {
    "dynamic": dict(sessions=[("aligned3", 8192)], masking="dynamic"),
    "dynamic4": dict(sessions=[("aligned4", 8192)], masking="dynamic"),
    "split": dict(sessions=[("aligned3", 2048), ("staggered", 2048), ("reverse", 2048),
                            ("aligned4", 2048)], masking="dynamic"),
    "split_cross": dict(sessions=[("aligned4", 2048), ("staggered", 2048), ("reverse", 2048),
                                  ("cpu_first", 2048)], masking="dynamic"),
    "split_domains": dict(sessions=[("aligned4", 2048), ("domain0", 2048), ("domain1", 2048),
                                    ("domain2", 2048)], masking="dynamic"),
}

TEST_POINTS = {"on": (0xFFFF, 0xFFFF), "off": (0, 0)}
HEADLINE_TEST_POINTS = "on"

FILL_NAMES = {setting: hold or "off" for setting, hold in FILL_HOLD.items()}


def log(tag, message):
    print(f"[{tag}] {message}", flush=True)


def slots_text(program):
    """Capture slots of a program as '{0} {0,1} {1,2} {2}', or of each session of a plan."""
    if program in PLANS:
        return " / ".join(slots_text(name) for name, _ in PLANS[program]["sessions"])
    starts, counts = PULSE_PROGRAMS[program]
    domains = [d for d in range(3) if (PROGRAM_DOMAINS.get(program, LOADED_DOMAINS) >> d) & 1]
    nslot = max(starts[d] + counts[d] for d in domains)
    slots = [[d for d in domains if starts[d] <= k < starts[d] + counts[d]] for k in range(nslot)]
    return " ".join("{" + ",".join(str(d) for d in slot) + "}" for slot in slots)


def session(patterns, reseed, program=HEADLINE_PROGRAM, test_points=HEADLINE_TEST_POINTS,
            fill=0, checkpoint=0, seed_base=0, mask_seed=0, xslices=None):
    starts, counts = PULSE_PROGRAMS[program]
    tp_ctrl, tp_obs = TEST_POINTS[test_points]
    dynamic = {}
    if xslices is not None:
        dynamic = dict(dynamic_masking=1, mask_seed=mask_seed,
                       xslices=list(xslices) + [None] * (8 - len(xslices)))
    return Session(domains=PROGRAM_DOMAINS.get(program, LOADED_DOMAINS), patterns=patterns,
                   reseed=reseed, checkpoint=checkpoint, fill=fill, seed_base=seed_base,
                   pulse_start=starts + [0] * 5, pulse_count=counts + [1] * 5,
                   tp_ctrl=tp_ctrl, tp_obs=tp_obs, **dynamic)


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

    def globals(self, sessions=1, domain=None):
        """Run settings of a whole-chip run, or of a run of one domain when domain is given."""
        scope = {} if domain is None else dict(scope=1, domain=domain)
        return Globals(sessions=sessions, seeds=list(SEED_TABLE), static_mask=self.static_mask,
                       **scope)

    def own_points(self, domain, test_points=HEADLINE_TEST_POINTS):
        """Control and observe point enables of one domain out of a test point setting."""
        tp_ctrl, tp_obs = TEST_POINTS[test_points]
        ctrl = sum(1 << i for i, d in enumerate(self.params["TP_CTRL_DOMAIN"]) if d == domain)
        obs = sum(1 << i for i, d in enumerate(self.params["TP_OBS_DOMAIN"]) if d == domain)
        return tp_ctrl & ctrl, tp_obs & obs

    def domain_session(self, domain, patterns, reseed, program=HEADLINE_PROGRAM,
                       test_points=HEADLINE_TEST_POINTS, mask_seed=0, xslices=None):
        """A BIST session of a run of one domain: that domain alone, its own test points,
        and its pulses taken from the whole-chip program."""
        s = session(patterns, reseed, program, test_points, mask_seed=mask_seed, xslices=xslices)
        s.domains = 1 << domain
        s.tp_ctrl, s.tp_obs = self.own_points(domain, test_points)
        return s

    def observed_cells(self):
        """Cells outside statically masked chains."""
        lengths = self.model.chain_lengths
        chain_of_cell = np.repeat(np.arange(len(lengths)), lengths)
        return ~np.isin(chain_of_cell, self.masked_chains)

    def masked_fraction(self):
        return 1.0 - self.observed_cells().mean()

    def x_cells(self, domain=None):
        """X cells as global indices and as (chain, unload slice), of one domain if given."""
        indices = cut_sim.ref_x_cells()
        chains = np.repeat(np.arange(len(self.model.chain_lengths)), self.model.chain_lengths)
        if domain is not None:
            indices = [i for i in indices if self.model.chain_domains[chains[i]] == domain]
        positions = np.asarray(indices, dtype=np.int64) - self.model.offsets[chains[indices]]
        pairs = [(int(chains[i]), int(self.model.chain_lengths[chains[i]] - 1 - p))
                 for i, p in zip(indices, positions)]
        return indices, pairs

    def dynamic_mask(self, trials=1 << 14, seed=5, domain=None):
        """BIST mask seed, X slice list and observed cells with no static mask.

        The seed selects every X cell. Among random seeds that do, the one that masks
        the fewest other cells of the listed slices is kept. With domain given, only that
        domain's X cells and chains count, and the observed cells are those that a run of
        the domain compacts.
        """
        indices, pairs = self.x_cells(domain)
        model = self.model if domain is None else self.model.domain_view(domain)
        if not pairs:
            raise ValueError(f"domain {domain} has no X cells to mask")
        xslices = sorted({t for _, t in pairs})
        masker = solver.MaskSolver(self.params)
        base = solver.mask_seed(self.params, pairs, xslices)
        rows = np.array([masker.select_row(c, t) for c, t in pairs], dtype=np.uint8)

        # Seeds that also select every X cell differ from base by the null space of rows
        width = self.params["PRPG_WIDTH"]
        system = solver.GF2(rows)
        null = system.null_space().view(np.ndarray).astype(np.uint8)
        rng = np.random.default_rng(seed)
        combos = rng.integers(0, 2, size=(trials, null.shape[0]), dtype=np.uint8)
        base_bits = np.array([(base >> i) & 1 for i in range(width)], dtype=np.uint8)
        candidates = (base_bits[np.newaxis, :] + combos.astype(np.int64) @ null) % 2
        cells = [(c, t) for t in xslices for c in range(self.params["NUM_CHAINS"])
                 if t < self.model.chain_lengths[c] and not model.outside[c]]
        select = np.array([masker.select_row(c, t) for c, t in cells], dtype=np.int64)
        weight = ((select @ candidates.T) % 2).sum(axis=0)
        best = candidates[int(np.argmin(weight))]
        mask_seed = solver.bits_to_int(best)

        # Observed cells from the model's own mask of an unload
        s = session(1, 0, mask_seed=mask_seed, xslices=xslices)
        masked = model.dynamic_mask(s, mask_seed) | model.outside[np.newaxis, :]
        observed = ~model.outside_cells
        t, chain = np.nonzero(model.unload_cell >= 0)
        observed[model.unload_cell[t, chain]] = ~masked[t, chain]
        if observed[indices].any():
            raise RuntimeError("the BIST mask seed leaves an X cell unmasked")
        return mask_seed, xslices, observed

    def pattern_loads(self, s):
        """Chain state after the load of each of the session's patterns, filler excluded."""
        slices, _ = self.model.load_slices(self.globals(), s)
        return self.model.loaded_states(slices)[:s.patterns]
