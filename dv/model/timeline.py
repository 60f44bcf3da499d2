# Pattern timeline

from dataclasses import dataclass
from typing import Dict, List, Optional, Tuple

from .build_params import domain_tables
from .regs import DIV_VALUES, MODE_TOPUP, as_globals, as_session

TAIL_MIN = 4

# The default INIT fills the ring but takes at most this many shift periods
INIT_SHIFT_PERIODS = 4


def init_eff(init, prpg_width, num_channels, div):
    if init:
        return init
    return min(-(-prpg_width // num_channels), INIT_SHIFT_PERIODS * div)


def slot_count(session):
    s = as_session(session)
    return max((s.pulse_start[d] + s.pulse_count[d] for d in s.domain_list()), default=0)


def capture_slots(session):
    """Domains that pulse in each capture slot, one set per slot."""
    s = as_session(session)
    slots = [set() for _ in range(slot_count(s))]
    for d in s.domain_list():
        for k in range(s.pulse_start[d], s.pulse_start[d] + s.pulse_count[d]):
            slots[k].add(d)
    return slots


def window_length(se_pre, se_post, nslot, div, topup=False, init=0):
    """WN in clk cycles."""
    length = se_pre + nslot + max(se_post, div // 2)
    return max(length, init) if topup else length


def pattern_period(max_chain_len, div, window):
    return max_chain_len * div + window


@dataclass
class LoadTimeline:
    """Event edges of one load and the window after it, relative to P(0)."""

    length: int
    div: int
    se_pre: int
    se_post: int
    domains: Tuple[int, ...]
    pulse_start: Tuple[int, ...]
    pulse_count: Tuple[int, ...]
    num_domains: int
    topup: bool = False
    init: int = 0
    scope_domain: Optional[int] = None

    @classmethod
    def for_session(cls, run, session, params):
        g = as_globals(run)
        s = as_session(session)
        topup = s.mode == MODE_TOPUP
        div = DIV_VALUES[g.div_sel]
        return cls(
            length=run_length(g, params), div=div, se_pre=g.se_pre,
            se_post=g.se_post, domains=tuple(s.domain_list()), pulse_start=tuple(s.pulse_start),
            pulse_count=tuple(s.pulse_count), num_domains=params["NUM_DOMAINS"], topup=topup,
            init=init_eff(s.init, params["PRPG_WIDTH"], params["NUM_CHANNELS"], div) if topup else 0,
            scope_domain=g.domain if g.one_domain else None,
        )

    @property
    def half(self):
        return self.div // 2

    @property
    def nslot(self):
        return max((self.pulse_start[d] + self.pulse_count[d] for d in self.domains), default=0)

    @property
    def window(self):
        return window_length(self.se_pre, self.se_post, self.nslot, self.div, self.topup, self.init)

    @property
    def period(self):
        return pattern_period(self.length, self.div, self.window)

    @property
    def w0(self):
        return self.shift_pulse(self.length - 1) + self.div

    # Load side

    def shift_pulse(self, t):
        return t * self.div

    def slice_edge(self, t):
        """Edge that presents cut_si slice t, samples unload slice t and steps the ring."""
        return self.shift_pulse(t) - self.half

    def shift_pulses(self):
        return [self.shift_pulse(t) for t in range(self.length)]

    # Window side

    def capture_slot(self, k):
        return self.w0 + self.se_pre + k

    def capture_pulses(self, domain):
        if domain not in self.domains:
            return []
        start = self.pulse_start[domain]
        return [self.capture_slot(k) for k in range(start, start + self.pulse_count[domain])]

    def se_fall(self, domain):
        return self.w0 if domain in self.domains else None

    def se_rise(self, domain):
        return self.w0 + self.se_pre + self.nslot if domain in self.domains else None

    def next_load(self):
        return self.w0 + self.window

    def reseed(self):
        return self.w0

    def snapshot(self):
        return self.w0 + 1

    def compare(self):
        return self.w0 + 2

    def golden_prefetch(self):
        return self.w0 + 2

    def topup_init_edges(self):
        first = self.w0 + self.window - self.half - 1 - self.init
        return [first + i for i in range(self.init)] if self.topup else []

    def channel_edges(self):
        """Edges that take a channel word: the INIT edges of the window before this load,
        relative to this load's P(0), then one per slice."""
        if not self.topup:
            return []
        first = -self.half - 1 - self.init
        return [first + i for i in range(self.init)] + [self.slice_edge(t) for t in range(self.length)]

    def strobe_cycles(self):
        """Edges after which chan_strobe is high for one cycle, relative to this load's P(0)."""
        return [edge - 1 for edge in self.channel_edges()]

    def topup_mask_seed(self):
        """Edge of the window that takes the mask seed and clears the ring, None in BIST."""
        return self.w0 + self.window - self.half - 1 - self.init if self.topup else None

    # Per-domain pulses

    def free_running(self, domain):
        """In a run of one domain every other domain's cut_clk follows clk throughout."""
        return self.scope_domain is not None and domain != self.scope_domain

    def clock_edges(self, domain, capture=True):
        """Edges of cut_clk pulses of one domain during the load and its window. A
        free-running domain pulses at every edge from P(0) up to the next load."""
        if self.free_running(domain):
            return list(range(self.next_load()))
        edges = self.shift_pulses()
        if capture:
            edges += self.capture_pulses(domain)
        return edges

    def events(self):
        """Every event of the load and its window as {name: edge or list of edges}."""
        result: Dict[str, object] = {
            "shift_pulse": self.shift_pulses(),
            "slice_edge": [self.slice_edge(t) for t in range(self.length)],
            "w0": self.w0,
            "capture_slot": [self.capture_slot(k) for k in range(self.nslot)],
            "next_load": self.next_load(),
            "reseed": self.reseed(),
            "snapshot": self.snapshot(),
            "compare": self.compare(),
            "golden_prefetch": self.golden_prefetch(),
        }
        for d in range(self.num_domains):
            result[f"capture_pulse_{d}"] = self.capture_pulses(d)
            result[f"se_fall_{d}"] = self.se_fall(d)
            result[f"se_rise_{d}"] = self.se_rise(d)
        if self.topup:
            result["topup_init"] = self.topup_init_edges()
            result["topup_mask_seed"] = self.topup_mask_seed()
        return result


def run_length(run, params):
    """Shift periods of each load: L_D in a run of domain D, MAX_CHAIN_LEN otherwise."""
    g = as_globals(run)
    if g.one_domain:
        return domain_tables(params)["DOMAIN_CHAIN_LEN"][g.domain]
    return params["MAX_CHAIN_LEN"]


def run_period(run, session, params):
    """Pattern period of a session in its run, L * DIV + WN with L from run_length."""
    return LoadTimeline.for_session(run, session, params).period


# Entry and exit of a run of one domain

SETTLE_CYCLES = 2
RELEASE_CYCLES = 2


def domain_entry_edges(close_edge):
    """Entry steps of a run of one domain. close_edge is E, the edge at which a whole-chip
    run would close its clock gates after the check."""
    e = close_edge
    return {"isolate": e, "close": e + SETTLE_CYCLES, "test_mode": e + SETTLE_CYCLES + 1,
            "scan_on": e + SETTLE_CYCLES + 2}


# Abort near the end of the configuration check

CHECK_ABORT_MARGIN = 3


def check_abort_outcome(taken_edge, close_edge):
    """Where an ABORT key taken by the register file at edge K ends a run whose check passes
    and whose entry closes the gates at E: "check" up to E - 3, "entry" from E - 2 on."""
    return "check" if taken_edge <= close_edge - CHECK_ABORT_MARGIN else "entry"


def tap_reset_key_edges(fall_edge):
    """First and last edge K of the key that a TAP reset acts as, for trst_n falling after
    edge T and no later than edge T + 1 (an asynchronously set flop and two synchronizer
    flops, one edge of which a fall close to T + 1 can miss)."""
    return fall_edge + 2, fall_edge + 3


def synchronized_edge(port_edge):
    """First edge at which the block acts on an rst_ack change, for the change that the
    edge port_edge samples first at the port (two synchronizer flops)."""
    return port_edge + 2


def domain_exit_edges(stop_edge, ack_high_edge, ack_low_edge=None):
    """Exit steps of a run of one domain.

    stop_edge is X. ack_high_edge and ack_low_edge are the first edges that sample rst_ack
    high and then low again at the port. The idle edge is None when ack_low_edge is.
    """
    x = stop_edge
    y = synchronized_edge(ack_high_edge)
    if y <= x + 1:
        raise ValueError(f"rst_ack is seen at edge {y}, before rst_req rises at {x + 1}")
    edges = {"stop": x, "request": x + 1, "release": y, "unisolate": y + RELEASE_CYCLES,
             "end_request": y + RELEASE_CYCLES + 1, "idle": None}
    if ack_low_edge is not None:
        idle = synchronized_edge(ack_low_edge)
        if idle <= edges["end_request"]:
            raise ValueError(f"rst_ack is seen low at edge {idle}, before rst_req falls")
        edges["idle"] = idle
    return edges


def handshake_retry_edges(retry_edge, ack_low_edge=None):
    """rst_req edges of a retry taken by the register file at edge K.

    ack_low_edge is the first edge that samples rst_ack low at the port after it was
    last high, None when it never rose. rst_req falls at K + 1 and rises at the first
    edge after K + 1 at which the synchronized rst_ack is low.
    """
    k = retry_edge
    low = k + 2
    if ack_low_edge is not None:
        low = max(low, synchronized_edge(ack_low_edge))
    return {"request_low": k + 1, "request_high": low}


def session_clock_edges(timeline, patterns, domain, last_load=None, last_window=False):
    """cut_clk pulse edges of one domain over a session, relative to P(0) of load 0.

    Loads 0 to N shift, and the windows after loads 0 to N - 1 capture. With last_load
    set, the session stops after that load as an abort leaves it, and last_window says
    whether the abort came during the window after it, which then runs in full. In a
    run of one domain every other domain pulses at each edge up to the last pulse of D.
    """
    if timeline.free_running(domain):
        own = session_clock_edges(timeline, patterns, timeline.scope_domain, last_load,
                                  last_window)
        return list(range(max(own) + 1)) if own else []
    last = patterns if last_load is None else last_load
    edges: List[int] = []
    for load in range(last + 1):
        origin = load * timeline.period
        edges += [origin + edge for edge in timeline.shift_pulses()]
        captured = load < patterns and (load < last or last_load is None or last_window)
        if captured:
            edges += [origin + edge for edge in timeline.capture_pulses(domain)]
    return edges


def session_se_edges(timeline, patterns, domain):
    """(fall, rise) pairs of cut_se for one domain over a full session, relative to P(0) of load 0."""
    pairs = []
    if domain not in timeline.domains:
        return pairs
    for load in range(patterns):
        origin = load * timeline.period
        pairs.append((origin + timeline.se_fall(domain), origin + timeline.se_rise(domain)))
    return pairs


# Diagnostic re-run


def raw_unload_length(params):
    """U, the shift periods of one raw unload."""
    return -(-params["NUM_CHAINS"] // params["NUM_CHANNELS"]) * (params["MAX_CHAIN_LEN"] + 1)


def fast_forward_steps(target, first_pattern, max_chain_len):
    """Ring steps of the fast-forward to slice 0 of load first_pattern."""
    s = as_session(target)
    since_seed = first_pattern % s.reseed if s.reseed else first_pattern
    return since_seed * max_chain_len


def fast_forward_limit(target, first_pattern, max_chain_len):
    """Most cycles that the fast-forward may take."""
    return first_pattern + fast_forward_steps(target, first_pattern, max_chain_len) + 64


@dataclass
class RerunTimeline(LoadTimeline):
    """Load, window and raw unload of one re-run pattern, relative to the load's P(0)."""

    raw_length: int = 0

    @classmethod
    def for_rerun(cls, run, target, params):
        base = LoadTimeline.for_session(run, target, params)
        return cls(**vars(base), raw_length=raw_unload_length(params))

    @property
    def period(self):
        return self.length * self.div + self.window + self.raw_length * self.div

    def next_load(self):
        return self.w0 + self.window + self.raw_length * self.div

    def raw_pulse(self, t):
        return self.w0 + self.window + t * self.div

    def raw_edge(self, t):
        """Edge that samples cut_so as stream bit t and sets chan_out to it."""
        return self.raw_pulse(t) - self.half

    def raw_pulses(self):
        return [self.raw_pulse(t) for t in range(self.raw_length)]

    def raw_edges(self):
        return [self.raw_edge(t) for t in range(self.raw_length)]

    def chan_in_edges(self):
        return [edge + 1 for edge in self.raw_edges()]

    def clock_edges(self, domain, capture=True):
        edges = super().clock_edges(domain, capture)
        return edges + self.raw_pulses() if capture else edges

    def events(self):
        result = super().events()
        result["raw_pulse"] = self.raw_pulses()
        result["raw_edge"] = self.raw_edges()
        result["chan_in_sample"] = self.chan_in_edges()
        return result


def rerun_clock_edges(rerun_timeline, patterns, domain, last_load=None, captured_last=True):
    """cut_clk pulse edges of one domain over a re-run session, relative to P(0) of its
    first load. With last_load set, loads 0 to last_load shift, and the last one is
    captured and unloaded only when captured_last is set."""
    last = patterns - 1 if last_load is None else last_load
    edges: List[int] = []
    for load in range(last + 1):
        origin = load * rerun_timeline.period
        complete = load < last or last_load is None or captured_last
        edges += [origin + edge for edge in rerun_timeline.clock_edges(domain, complete)]
    return edges
