# Transaction-level model of the subsystem

import copy
from dataclasses import dataclass, field
from typing import List, Optional

import numpy as np

from . import build_params, compactor, config_check, regs, ring, timeline
from .regs import ResultRecord, as_globals, as_session

X = 2

# Raw stream sources other than a cell
RAW_HOP = -1
RAW_CHAN_IN = -2
RAW_NONE = -3

PARAMETER_RANGES = {
    "NUM_CHAINS": (1, 512),
    "MAX_CHAIN_LEN": (2, 4096),
    "NUM_CHANNELS": (1, 16),
    "NUM_DOMAINS": (1, 8),
    "PRPG_WIDTH": (16, 64),
    "MISR_WIDTH": (16, 64),
    "NUM_SESSIONS": (1, 8),
    "NUM_SEEDS": (1, 64),
    "GOLDEN_DEPTH": (1, 1024),
    "NUM_TP_CTRL": (0, 256),
    "NUM_TP_OBS": (0, 256),
}

ABORT_SOURCES = {"key": regs.ABORT_KEY_SOURCE, "tap": regs.ABORT_TAP_RESET,
                 "timeout": regs.ABORT_TIMEOUT, "thermal": regs.ABORT_THERMAL}


def abort_sticky(source):
    """STICKY bit that an abort of a source sets beside done."""
    return {regs.ABORT_TIMEOUT: regs.STICKY_TIMEOUT,
            regs.ABORT_THERMAL: regs.STICKY_THERMAL}.get(source, regs.STICKY_ABORTED)


class IllegalConfiguration(ValueError):
    """The parameters are outside the legal region."""


class XInMisrError(AssertionError):
    """An unmasked X would reach the MISR."""

    def __init__(self, session, load, slice_index, chain, cell):
        self.session = session
        self.load = load
        self.slice_index = slice_index
        self.chain = chain
        self.cell = cell
        super().__init__(
            f"X reaches the MISR: session {session}, load {load}, unload slice {slice_index}, "
            f"chain {chain}, captured cell {cell}")


@dataclass
class SessionTrace:
    """Scan data of one session, arrays indexed by load."""

    load_slices: Optional[np.ndarray] = None
    loaded_states: Optional[np.ndarray] = None
    captured: Optional[np.ndarray] = None
    unload_slices: Optional[np.ndarray] = None
    misr_inputs: Optional[np.ndarray] = None
    ring_states: Optional[np.ndarray] = None
    unload_masks: Optional[np.ndarray] = None
    mask_seeds: Optional[np.ndarray] = None
    slots: List[set] = field(default_factory=list)


@dataclass
class RerunTrace:
    """Scan data of a re-run session, arrays indexed by the re-run's patterns."""

    target: int = 0
    interval: int = 0
    first_pattern: int = 0
    end_pattern: int = 0
    load_slices: Optional[np.ndarray] = None
    loaded_states: Optional[np.ndarray] = None
    captured: Optional[np.ndarray] = None
    ring_states: Optional[np.ndarray] = None
    toggle_states: Optional[np.ndarray] = None
    raw_streams: Optional[np.ndarray] = None
    chan_in_words: Optional[np.ndarray] = None
    slots: List[set] = field(default_factory=list)
    tp_ctrl: int = 0
    tp_obs: int = 0

    @property
    def patterns(self):
        """Pattern numbers of the target session, in the order the re-run applies them."""
        return list(range(self.first_pattern, self.first_pattern + len(self.load_slices)))


@dataclass
class SessionResult:
    index: int
    record: ResultRecord
    signatures: List[int]
    interval_ends: List[int]
    loads_run: int
    trace: Optional[SessionTrace] = None


@dataclass
class RunResult:
    sticky: int = 0
    error_code: int = 0
    error_session: int = 0
    abort_source: int = 0
    records: List[ResultRecord] = field(default_factory=list)
    sessions: List[SessionResult] = field(default_factory=list)
    entered_test_mode: bool = False
    windows: Optional[List[List[int]]] = None
    scope: int = regs.SCOPE_CHIP
    domain: int = 0

    @property
    def error_info(self):
        return regs.error_info_word(self.error_code, self.error_session, self.abort_source)

    def irq(self, irq_en):
        return bool(self.sticky & irq_en)


def interval_ends(patterns, checkpoint):
    """Load that closes each interval (the unload of its last pattern)."""
    if checkpoint == 0:
        return [patterns]
    return [min((i + 1) * checkpoint, patterns) for i in range(-(-patterns // checkpoint))]


class LbistModel:
    """Whole-run model: stimulus, capture through a CUT object, compaction and results."""

    def __init__(self, params, modes=config_check.RUNNABLE_MODES, mbist=None):
        self.params = dict(params)
        self.modes = tuple(modes)
        self.mbist = mbist
        p = self.params
        for name, (low, high) in PARAMETER_RANGES.items():
            if name not in p:
                raise IllegalConfiguration(f"parameter {name} is missing")
            if not low <= p[name] <= high:
                raise IllegalConfiguration(f"{name} = {p[name]} is outside {low} to {high}")
        self.num_chains = p["NUM_CHAINS"]
        self.length = p["MAX_CHAIN_LEN"]
        self.prpg_width = p["PRPG_WIDTH"]
        self.misr_width = p["MISR_WIDTH"]

        # Legal region of the phase shifter
        limit = ring.legal_chain_len(self.prpg_width, self.num_chains)
        if self.length > limit:
            raise IllegalConfiguration(
                f"MAX_CHAIN_LEN {self.length} exceeds SEP({self.prpg_width}, "
                f"{ring.ceil_log2(self.num_chains)}) = {limit}")
        if self.num_chains > compactor.max_chains(self.misr_width):
            raise IllegalConfiguration(f"a {self.misr_width}-bit MISR has too few columns")

        # CUT chains
        lengths = np.asarray(p.get("chain_lengths", [self.length] * self.num_chains), dtype=np.int64)
        domains = np.asarray(p.get("chain_domains", [0] * self.num_chains), dtype=np.int64)
        if lengths.shape != (self.num_chains,) or domains.shape != (self.num_chains,):
            raise IllegalConfiguration("chain_lengths and chain_domains need one entry per chain")
        if lengths.min() < 1 or lengths.max() > self.length:
            raise IllegalConfiguration("every chain must have 1 to MAX_CHAIN_LEN cells")
        if domains.min() < 0 or domains.max() >= p["NUM_DOMAINS"]:
            raise IllegalConfiguration("a chain names a domain at or above NUM_DOMAINS")
        self.chain_lengths = lengths
        self.chain_domains = domains
        self.offsets = np.concatenate([[0], np.cumsum(lengths)[:-1]]).astype(np.int64)
        self.num_cells = int(lengths.sum())

        # Domain tables of the run of one domain
        error = build_params.domain_table_error(p)
        if error:
            raise IllegalConfiguration(error)
        self.tables = build_params.domain_tables(p)
        self.chain_domain_table = np.asarray(self.tables["CHAIN_DOMAIN"], dtype=np.int64)
        for domain, limit in enumerate(self.tables["DOMAIN_CHAIN_LEN"]):
            longest = lengths[self.chain_domain_table == domain].max(initial=0)
            if longest > limit:
                raise IllegalConfiguration(
                    f"domain {domain} has a chain of {longest} cells, DOMAIN_CHAIN_LEN is {limit}")
        self.scope_domain = None
        self.outside = np.zeros(self.num_chains, dtype=bool)
        self._views = {}

        # Datapath blocks
        self.ring_poly = ring.poly_mask(self.prpg_width)
        self.misr_poly = ring.poly_mask(self.misr_width)
        self.shifter = ring.PhaseShifter(self.prpg_width, self.num_chains)
        self.compactor = compactor.Compactor(self.num_chains, self.misr_width)
        self._build_maps()

    def _build_maps(self):
        L, C = self.length, self.num_chains
        chain_of_cell = np.repeat(np.arange(C), self.chain_lengths)
        position = np.arange(self.num_cells) - self.offsets[chain_of_cell]

        # Cell i of a chain holds slice L - 1 - i. Chains outside the domain under test
        # can be longer than L and never shift, so their cells read slice 0 until
        # loaded_states overwrites them.
        self.load_gather = (np.maximum(L - 1 - position, 0) * C + chain_of_cell).astype(np.int64)
        self.outside_cells = self.outside[chain_of_cell]

        # Unload slice t is cell l - 1 - t, then load slice t - l of the next pattern
        t = np.arange(L)[:, np.newaxis]
        lengths = self.chain_lengths[np.newaxis, :]
        chains = np.arange(C)[np.newaxis, :]
        from_cell = self.offsets[np.newaxis, :] + lengths - 1 - t
        from_load = self.num_cells + (t - lengths) * C + chains
        self.unload_gather = np.where(t < lengths, from_cell, from_load).astype(np.int64)
        self.unload_cell = np.where(t < lengths, from_cell, -1)

        # A run of one domain refuses re-run sessions, so its view has no raw maps
        if self.scope_domain is None:
            self._build_raw_maps()

    def _build_raw_maps(self):
        """Source of every bit of each group's raw stream: a cell, a hop zero or chan_in."""
        C, channels = self.num_chains, self.params["NUM_CHANNELS"]
        self.raw_length = -(-C // channels) * (self.length + 1)
        self.raw_cell = np.full((channels, self.raw_length), RAW_HOP, dtype=np.int64)
        self.raw_chan_in = np.full((channels, self.raw_length), -1, dtype=np.int64)
        for group in range(channels):
            if group >= C:
                self.raw_cell[group] = RAW_NONE
                continue
            position = 0
            for chain in range(group, C, channels):
                length = int(self.chain_lengths[chain])
                first = int(self.offsets[chain])
                self.raw_cell[group, position:position + length] = \
                    np.arange(first + length - 1, first - 1, -1)
                position += length + 1
            self.raw_cell[group, position:] = RAW_CHAN_IN
            self.raw_chan_in[group, position:] = np.arange(self.raw_length - position)

    def raw_groups(self):
        """Chains of each raw unload group, nearest to chan_out first."""
        channels = self.params["NUM_CHANNELS"]
        return [list(range(group, self.num_chains, channels)) for group in range(channels)]

    def raw_source(self, group, bit):
        """("cell", chain, cell), ("hop",), ("chan_in", sample) or ("none",) for one stream bit."""
        cell = int(self.raw_cell[group, bit])
        if cell >= 0:
            chain = int(np.searchsorted(self.offsets, cell, side="right") - 1)
            return ("cell", chain, cell - int(self.offsets[chain]))
        if cell == RAW_CHAN_IN:
            return ("chan_in", int(self.raw_chan_in[group, bit]))
        return ("hop",) if cell == RAW_HOP else ("none",)

    # Stimulus

    def _ring_sequence(self, run, session, loads):
        """Ring and toggle states S(j, t) and T(j, t) for loads 0 to loads - 1."""
        W, L = self.prpg_width, self.length
        s = session
        ring_states = []
        toggle_states = []
        state = toggle = None
        for j in range(loads):
            if j == 0 or (s.reseed and j < s.patterns and j % s.reseed == 0):
                index = s.seed_base + (j // s.reseed if s.reseed else 0)
                state = run.seed(index) & ((1 << W) - 1)
                toggle = ring.toggle_seed(state, W)
            states, state = ring.run_states(state, L, W, self.ring_poly)
            ring_states += states
            if s.fill:
                toggles, toggle = ring.run_states(toggle, L, W, self.ring_poly)
                toggle_states += toggles
        ring_states = np.array(ring_states, dtype=np.uint64).reshape(loads, L)
        toggle_states = np.array(toggle_states, dtype=np.uint64).reshape(loads, L) if s.fill else None
        return ring_states, toggle_states

    def init_eff(self, run, session):
        return timeline.init_eff(as_session(session).init, self.prpg_width,
                                 self.params["NUM_CHANNELS"], as_globals(run).div)

    def channel_words(self, run, session, load):
        """Channel words of one top-up load, zero where the session gives none."""
        s = as_session(session)
        count = self.init_eff(run, s) + self.length
        given = s.channel_words or []
        words = list(given[load]) if load < len(given) and given[load] is not None else [0] * count
        if len(words) != count:
            raise ValueError(f"top-up load {load} takes {count} channel words, got {len(words)}")
        return words

    def _topup_sequence(self, run, session, loads):
        """Ring states S(j, t) of top-up loads and the mask seed that each load leaves."""
        W, L = self.prpg_width, self.length
        width_mask = (1 << self.params["NUM_CHANNELS"]) - 1
        ring_states = np.zeros((loads, L), dtype=np.uint64)
        end_states = np.zeros(loads, dtype=np.uint64)
        for j in range(loads):
            words = [word & width_mask for word in self.channel_words(run, session, j)]
            states, end_states[j] = ring.topup_states(words, self.init_eff(run, session), L, W,
                                                      self.ring_poly, self.params["NUM_CHANNELS"])
            ring_states[j] = states
        return ring_states, end_states

    def load_slices(self, run, session, loads=None):
        """cut_si of every chain in every slice, [loads, L, chains], and the ring states."""
        run, s = as_globals(run), as_session(session)
        loads = s.patterns + 1 if loads is None else loads
        L, C = self.length, self.num_chains
        if s.mode == regs.MODE_TOPUP:
            ring_states, _ = self._topup_sequence(run, s, loads)
            return self.shifter.outputs(ring_states.ravel()).reshape(loads, L, C), ring_states
        ring_states, toggle_states = self._ring_sequence(run, s, loads)
        slices = self.shifter.outputs(ring_states.ravel()).reshape(loads, L, C)

        # Hold the previous bit where take(c, t) is 0
        if s.fill and s.mode == regs.MODE_BIST:
            take = ring.take_bits(toggle_states.ravel(), self.prpg_width, s.fill, C)
            take = take.reshape(loads, L, C).astype(bool)
            take[:, 0, :] = True
            source = np.where(take, np.arange(L, dtype=np.int16)[np.newaxis, :, np.newaxis],
                              np.int16(0))
            np.maximum.accumulate(source, axis=1, out=source)
            slices = np.take_along_axis(slices, source, axis=1)
        return slices, ring_states

    def loaded_states(self, slices):
        """Cell state after each load, [loads, cells], chain-major and head first. In a run
        of one domain the cells of every other domain hold functional state, given as X."""
        flat = slices.reshape(slices.shape[0], -1)
        states = flat[:, self.load_gather]
        if self.scope_domain is not None:
            states[:, self.outside_cells] = X
        return states

    # Run of one domain

    def domain_length(self, domain):
        """L_d, the shift periods of each load in a run of domain d."""
        return self.tables["DOMAIN_CHAIN_LEN"][domain]

    def domain_view(self, domain):
        """The model as a run of one domain sees it: L = L_D and every chain outside D
        masked in every unload."""
        if self.scope_domain is not None:
            raise ValueError("a domain view has no views of its own")
        if not 0 <= domain < self.params["NUM_DOMAINS"]:
            raise ValueError(f"domain {domain} is not below NUM_DOMAINS")
        if domain not in self._views:
            view = copy.copy(self)
            view._views = {}
            view.scope_domain = domain
            view.length = self.domain_length(domain)
            view.outside = self.chain_domain_table != domain
            view.raw_cell = view.raw_chan_in = None
            view._build_maps()
            self._views[domain] = view
        return self._views[domain]

    def for_run(self, run):
        """The model that a run executes on: the domain view in a run of one domain."""
        run = as_globals(run)
        return self.domain_view(run.domain) if run.one_domain else self

    # Capture and unload

    def _capture(self, cut, states, slots, s):
        if self.scope_domain is None:
            captured = cut.capture(states, slots, s.tp_ctrl, s.tp_obs)
        else:
            captured = cut.capture(states, slots, s.tp_ctrl, s.tp_obs, domain=self.scope_domain)
        captured = np.asarray(captured)
        if captured.shape != states.shape:
            raise ValueError(f"CUT returned shape {captured.shape}, expected {states.shape}")
        if captured.size and captured.max() > X:
            raise ValueError("CUT returned a value other than 0, 1 or X")
        return captured.astype(np.uint8)

    def unload_slices(self, captured, slices):
        """Unload slices of loads 1 and up, [loads - 1, L, chains], before masking."""
        count = captured.shape[0]
        rows = np.concatenate([captured, slices[1:count + 1].reshape(count, -1)], axis=1)
        unload = rows[:, self.unload_gather]
        if self.scope_domain is not None:
            unload[:, :, self.outside] = X
        return unload

    def mask_seeds(self, run, session, loads):
        """Mask LFSR seed of the unload in each load, zero for load 0 in top-up sessions."""
        s = as_session(session)
        W = self.prpg_width
        if s.mode == regs.MODE_TOPUP:
            seeds = np.zeros(loads, dtype=np.uint64)
            if loads > 1:
                _, end_states = self._topup_sequence(run, s, loads - 1)
                seeds[1:] = end_states
            return seeds
        return np.full(loads, s.mask_seed & ((1 << W) - 1), dtype=np.uint64)

    def dynamic_mask(self, session, seed):
        """sel(c, t) & en(t) of one unload, [L, chains] of bool."""
        s = as_session(session)
        W = self.prpg_width
        states = ring.mask_states(int(seed) & ((1 << W) - 1), self.length, W, self.ring_poly)
        select = ring.mask_selects(states, self.shifter).astype(bool)
        enable = ring.mask_enables(states, W, s.valid_xslices(), s.mode == regs.MODE_TOPUP)
        return select & enable.astype(bool)[:, np.newaxis]

    def unload_masks(self, run, session, seeds):
        """Masked chains of every unload slice, [unloads, L, chains] of bool.

        seeds holds the mask seed of each unload. A BIST session gives the same mask to
        every unload, so the result is a broadcast view there.
        """
        run, s = as_globals(run), as_session(session)
        L, C = self.length, self.num_chains
        static = np.array([(run.static_mask >> c) & 1 for c in range(C)], dtype=bool)
        static |= self.outside
        count = len(seeds)
        if not s.dynamic_masking:
            return np.broadcast_to(static, (count, L, C))
        if s.mode != regs.MODE_TOPUP:
            single = static[np.newaxis, :] | self.dynamic_mask(s, s.mask_seed)
            return np.broadcast_to(single, (count, L, C))
        masks = np.empty((count, L, C), dtype=bool)
        for index, seed in enumerate(seeds):
            masks[index] = static[np.newaxis, :] | self.dynamic_mask(s, seed)
        return masks

    def _check_x(self, session_index, unload, masked):
        live = (unload == X) & ~masked
        if live.any():
            load, t, chain = (int(v) for v in np.argwhere(live)[0])
            cell = int(self.unload_cell[t, chain] - self.offsets[chain])
            raise XInMisrError(session_index, load + 1, t, chain, cell)

    # Sessions

    def simulate_session(self, index, run, session, cut, last_load=None, compare=True,
                         keep_trace=True):
        """Run one session up to last_load (all loads when None) and build its record."""
        run, s = as_globals(run), as_session(session)
        N = s.patterns
        last = N if last_load is None else last_load
        if not -1 <= last <= N:
            raise ValueError(f"last load must be -1 to {N}, got {last}")
        loads = last + 1
        L, C = self.length, self.num_chains
        slots = timeline.capture_slots(s)

        # Load data of every load that shifts
        if loads:
            slices, ring_states = self.load_slices(run, s, loads)
            states = self.loaded_states(slices)
        else:
            slices = np.zeros((0, L, C), dtype=np.uint8)
            ring_states = np.zeros((0, L), dtype=np.uint64)
            states = np.zeros((0, self.num_cells), dtype=np.uint8)

        # Capture the patterns whose responses are unloaded
        unloaded = max(0, last)
        if unloaded:
            captured = self._capture(cut, states[:unloaded], slots, s)
            unload = self.unload_slices(captured, slices)
        else:
            captured = np.zeros((0, self.num_cells), dtype=np.uint8)
            unload = np.zeros((0, L, C), dtype=np.uint8)

        # Mask and compact
        seeds = self.mask_seeds(run, s, loads) if loads else np.zeros(0, dtype=np.uint64)
        masked = self.unload_masks(run, s, seeds[1:unloaded + 1])
        self._check_x(index, unload, masked)
        compacted = np.where(masked, 0, unload).astype(np.uint8)
        inputs = self.compactor.inputs(compacted.reshape(-1, C)).reshape(unloaded, L)

        # Sign every interval that closes by the last load
        ends = [end for end in interval_ends(N, s.checkpoint) if end <= last]
        misr = compactor.Misr(self.misr_width, self.misr_poly)
        signatures = []
        begin = 1
        for end in ends:
            misr.clear()
            signatures.append(misr.run(inputs[begin - 1:end].ravel().tolist()))
            begin = end + 1

        # Result record, where a session that shifted its filler load has run to its end
        ran = last == N
        record = ResultRecord(ran=ran, aborted=not ran, intervals=len(signatures))
        if signatures:
            record.last_signature = signatures[-1]
        if compare:
            for interval, signature in enumerate(signatures):
                golden = self._golden(run, s.golden_base + interval)
                if signature != golden and not record.fail:
                    record.fail = True
                    record.fail_interval = interval
                    record.fail_pattern = ends[interval] - 1
                    record.fail_signature = signature

        trace = None
        if keep_trace:
            full_unload = np.full((loads, L, C), X, dtype=np.uint8)
            full_unload[1:] = unload
            full_inputs = np.zeros((loads, L), dtype=np.uint64)
            full_inputs[1:] = inputs
            full_masks = np.zeros((loads, L, C), dtype=bool)
            full_masks[1:] = masked
            trace = SessionTrace(load_slices=slices, loaded_states=states, captured=captured,
                                 unload_slices=full_unload, misr_inputs=full_inputs,
                                 ring_states=ring_states, unload_masks=full_masks,
                                 mask_seeds=seeds, slots=slots)
        return SessionResult(index, record, signatures, ends, loads, trace)

    # Diagnostic re-run

    def raw_streams(self, captured, chan_in_words):
        """chan_out stream of every group for each captured pattern, [patterns, channels, U].

        chan_in_words gives the U words that chan_in supplied in each raw unload, bit g of a
        word on channel g. Cells that captured X send X (2), and a channel without a group
        sends zeros.
        """
        count = captured.shape[0]
        channels = self.params["NUM_CHANNELS"]
        words = np.asarray(chan_in_words, dtype=np.uint64).reshape(count, self.raw_length)
        streams = np.zeros((count, channels, self.raw_length), dtype=np.uint8)
        for group in range(channels):
            cells = self.raw_cell[group]
            from_cell = cells >= 0
            streams[:, group, from_cell] = captured[:, cells[from_cell]]
            from_channel = cells == RAW_CHAN_IN
            samples = self.raw_chan_in[group, from_channel]
            streams[:, group, from_channel] = \
                ((words[:, samples] >> np.uint64(group)) & np.uint64(1)).astype(np.uint8)
        return streams

    def rerun_chan_in(self, session, count):
        """chan_in words of each raw unload of a re-run session, zero where none are given."""
        s = as_session(session)
        given = s.channel_words or []
        words = np.zeros((count, self.raw_length), dtype=np.uint64)
        width_mask = (1 << self.params["NUM_CHANNELS"]) - 1
        for k in range(count):
            if k < len(given) and given[k] is not None:
                if len(given[k]) != self.raw_length:
                    raise ValueError(f"raw unload {k} takes {self.raw_length} chan_in words, "
                                     f"got {len(given[k])}")
                words[k] = [word & width_mask for word in given[k]]
        return words

    def simulate_rerun(self, index, run, session, sessions, cut, last_pattern=None,
                       keep_trace=True):
        """Run a re-run session to its end, or up to the raw unload of its pattern
        last_pattern (counted from 0 within the re-run, -1 for none)."""
        run, s = as_globals(run), as_session(session)
        target = config_check.target_session(sessions, s.diag_session)
        first, end = config_check.rerun_patterns(target, s.diag_interval)
        count = end - first
        done = count if last_pattern is None else last_pattern + 1
        if not 0 <= done <= count:
            raise ValueError(f"last pattern must be -1 to {count - 1}, got {last_pattern}")

        # Load the patterns of the interval as the target session loaded them
        ring_states, toggle_states = self._ring_sequence(run, target, end)
        slices, _ = self.load_slices(run, target, end)
        slices = slices[first:first + done]
        states = self.loaded_states(slices) if done else \
            np.zeros((0, self.num_cells), dtype=np.uint8)
        slots = timeline.capture_slots(target)

        # Capture and unload raw
        if done:
            captured = self._capture(cut, states, slots, target)
        else:
            captured = np.zeros((0, self.num_cells), dtype=np.uint8)
        chan_in = self.rerun_chan_in(s, count)[:done]
        streams = self.raw_streams(captured, chan_in)

        record = ResultRecord(ran=done == count, aborted=done < count)
        trace = None
        if keep_trace:
            trace = RerunTrace(
                target=s.diag_session, interval=s.diag_interval, first_pattern=first,
                end_pattern=end, load_slices=slices, loaded_states=states, captured=captured,
                ring_states=ring_states[first:first + done],
                toggle_states=None if toggle_states is None else toggle_states[first:first + done],
                raw_streams=streams, chan_in_words=chan_in, slots=slots,
                tp_ctrl=target.tp_ctrl, tp_obs=target.tp_obs)
        return SessionResult(index, record, [], [], done, trace)

    def _golden(self, run, entry):
        if entry >= len(run.goldens) or run.goldens[entry] is None:
            raise ValueError(f"golden entry {entry} is compared but was never written")
        return run.goldens[entry] & ((1 << self.misr_width) - 1)

    # Runs

    def run(self, run, sessions, cut, abort=None, keep_trace=True, prior=None, compare=True,
            throttle=None):
        """Simulate START to idle.

        abort is None or (session, last_load, source) with source "key", "tap", "timeout"
        or "thermal": the abort takes effect after load last_load of that session (-1 for
        its lead-in). In a re-run session last_load counts the re-run's own patterns, and
        the abort takes effect after the raw unload of that pattern. In a memory session
        last_load is the first bus cycle, counted from the session's first operation, that
        carries no operation (-1 and 0 for none at all). prior is the RunResult of an
        earlier run whose records survive a failed check. With compare False the goldens are not read and no interval fails.
        throttle is the config_check.ThrottleAtStart of the run for codes 29 to 31.

        A Globals record with scope 1 makes this a run of its domain D. Each load then
        shifts L_D slices, the CUT captures with D isolated, and every chain outside D
        is masked in every unload.
        """
        run = as_globals(run)
        sessions = [as_session(s) for s in sessions]
        result = RunResult(sticky=prior.sticky if prior else 0)
        empty = [ResultRecord() for _ in range(self.params["NUM_SESSIONS"])]
        result.records = list(prior.records) if prior else empty

        # Configuration check
        code, session_index = config_check.check(run, sessions, self.params, self.modes,
                                                 throttle=throttle)
        if code:
            result.sticky |= regs.STICKY_CONFIG_ERROR
            result.error_code, result.error_session = code, session_index
            return result

        # Sessions in order, records and memory results cleared by the passing check
        result.records = [ResultRecord() for _ in range(self.params["NUM_SESSIONS"])]
        result.entered_test_mode = True
        if run.one_domain:
            result.scope, result.domain = regs.SCOPE_DOMAIN, run.domain
            return self.domain_view(run.domain)._run_sessions(run, sessions, cut, abort,
                                                             keep_trace, compare, result)
        return self._run_sessions(run, sessions, cut, abort, keep_trace, compare, result)

    def _run_sessions(self, run, sessions, cut, abort, keep_trace, compare, result):
        if self.mbist is not None:
            self.mbist.start()
        for index in range(run.sessions):
            last_load = None
            if abort is not None and abort[0] == index:
                last_load = abort[1]
            if sessions[index].mode == regs.MODE_MEMORY:
                outcome = self.simulate_memory_session(index, sessions[index], last_load)
                if outcome.record.repaired:
                    result.sticky |= regs.STICKY_MEM_REPAIRED
            elif sessions[index].mode == regs.MODE_RERUN:
                outcome = self.simulate_rerun(index, run, sessions[index], sessions, cut,
                                              last_load, keep_trace=keep_trace)
            else:
                outcome = self.simulate_session(index, run, sessions[index], cut, last_load,
                                                compare=compare, keep_trace=keep_trace)
            result.sessions.append(outcome)
            result.records[index] = outcome.record
            if outcome.record.fail:
                result.sticky |= regs.STICKY_FAIL
            if last_load is not None:
                source = ABORT_SOURCES[abort[2]]
                result.abort_source = source
                result.sticky |= abort_sticky(source)
                break
        result.sticky |= regs.STICKY_DONE
        if self.mbist is not None:
            result.windows = [list(window) for window in self.mbist.windows]
        return result

    def simulate_memory_session(self, index, session, stop_cycle=None):
        """Run a memory session on the model's collars. stop_cycle, counted from the
        session's first bus operation, is the first cycle that carries no operation after
        an abort or timeout."""
        if self.mbist is None:
            raise ValueError(f"session {index} is a memory session, but the model has no memories")
        if stop_cycle is not None:
            stop_cycle = max(0, stop_cycle)
        outcome = self.mbist.run_session(as_session(session), stop_cycle)
        record = ResultRecord(ran=outcome.ran, aborted=outcome.aborted, fail=outcome.fail,
                              repaired=outcome.repaired)
        return SessionResult(index, record, [], [], 0, outcome)

    def abort_result(self, run, sessions, cut, session, last_load, source="key", keep_trace=False):
        """Expected outcome of an abort that takes effect after load last_load of a session."""
        return self.run(run, sessions, cut, abort=(session, last_load, source),
                        keep_trace=keep_trace)

    def abort_during_check(self, source="key", prior=None):
        """An abort while the configuration is checked: done and the source's bit, nothing else."""
        result = RunResult(sticky=(prior.sticky if prior else 0)
                           | regs.STICKY_DONE | abort_sticky(ABORT_SOURCES[source]))
        result.records = list(prior.records) if prior else [
            ResultRecord() for _ in range(self.params["NUM_SESSIONS"])]
        result.abort_source = ABORT_SOURCES[source]
        return result

    def signatures(self, run, sessions, cut):
        """Interval signatures of every session of the run, for use as goldens."""
        run = as_globals(run)
        sessions = [as_session(s) for s in sessions]
        code, index = config_check.check(run, sessions, self.params, self.modes)
        if code:
            raise ValueError(f"configuration check fails with code {code} in session {index}")
        model = self.for_run(run)
        return [[] if sessions[i].mode in (regs.MODE_RERUN, regs.MODE_MEMORY) else
                model.simulate_session(i, run, sessions[i], cut, compare=False,
                                       keep_trace=False).signatures
                for i in range(run.sessions)]

    def goldens_for(self, run, sessions, cut):
        """Golden table contents that make every interval of the run pass."""
        run = as_globals(run)
        table = list(run.goldens) + [None] * max(0, self.params["GOLDEN_DEPTH"] - len(run.goldens))
        for s, signatures in zip(sessions, self.signatures(run, sessions, cut)):
            base = as_session(s).golden_base
            for interval, signature in enumerate(signatures):
                table[base + interval] = signature
        return table
