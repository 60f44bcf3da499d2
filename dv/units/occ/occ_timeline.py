"""Pattern timeline of one session, from the interface specification"""

from dataclasses import dataclass, field

TAIL_CYCLES = 4
CAPTURE_SLOTS = 16
MAX_PULSES = 4
DIVIDERS = {0: 2, 1: 4, 2: 8}
MODE_BIST = 0
MODE_TOPUP = 1

STROBES = (
    "shift_pulse_early",
    "shift_capture_valid",
    "shift_slice",
    "shift_slice_first",
    "shift_lead_w0",
    "shift_window_w0",
    "shift_tail_w0",
    "shift_load_start",
    "shift_done",
    "shift_topup_clear",
    "shift_topup_inject",
    "chan_strobe",
)


@dataclass(frozen=True)
class SessionConfig:
    """Session fields as the sequencer hands them to the timing engine"""

    div_sel: int
    se_pre: int
    se_post: int
    domains: tuple
    counts: tuple
    starts: tuple
    mode: int = MODE_BIST
    init: int = 0

    @property
    def div(self):
        return DIVIDERS[self.div_sel]

    @property
    def half(self):
        return self.div // 2

    @property
    def nslot(self):
        return max(self.starts[domain] + self.counts[domain] for domain in self.domains)

    @property
    def window(self):
        capture = self.se_pre + self.nslot + max(self.se_post, self.half)
        if self.mode == MODE_TOPUP:
            return max(capture, self.init)
        return capture

    @property
    def domain_mask(self):
        return sum(1 << domain for domain in self.domains)

    @property
    def pulse_count_field(self):
        return sum((count - 1) << (2 * domain) for domain, count in enumerate(self.counts))

    @property
    def pulse_start_field(self):
        return sum(start << (4 * domain) for domain, start in enumerate(self.starts))

    def describe(self):
        program = ", ".join(
            f"d{domain}:{self.starts[domain]}+{self.counts[domain]}" for domain in self.domains
        )
        mode = f"top-up INIT {self.init}" if self.mode == MODE_TOPUP else "BIST"
        return (
            f"DIV {self.div} SE_PRE {self.se_pre} SE_POST {self.se_post} {mode} "
            f"NSLOT {self.nslot} WN {self.window} [{program}]"
        )


@dataclass
class StopPlan:
    """seq_stop as a list of rules tied to the session's own sample points

    A point is ("start", 0) for the cycle of seq_sess_start, ("load_start", j) for the
    cycle of load j's shift_load_start, ("point1", j) for the cycle of load j's last
    shift_slice and ("point2", j) for two cycles before the first slice edge that follows
    window j (j = -1 for the lead-in). A hold keeps seq_stop high from the point plus its
    offset until shift_done; a pulse raises it for that one cycle only.
    """

    holds: list = field(default_factory=list)
    pulses: list = field(default_factory=list)
    resolved_holds: list = field(default_factory=list)
    resolved_pulses: set = field(default_factory=set)

    def resolve(self, kind, index, cycle):
        for rule_kind, rule_index, offset in self.holds:
            if (rule_kind, rule_index) == (kind, index):
                self.resolved_holds.append(cycle + offset)
        for rule_kind, rule_index, offset in self.pulses:
            if (rule_kind, rule_index) == (kind, index):
                self.resolved_pulses.add(cycle + offset)

    def level(self, cycle):
        if cycle in self.resolved_pulses:
            return True
        return any(cycle >= start for start in self.resolved_holds)


@dataclass
class SessionTimeline:
    """Every event the specification places in one session"""

    config: SessionConfig
    strobes: dict = field(default_factory=lambda: {name: set() for name in STROBES})
    slice_index: dict = field(default_factory=dict)
    capture_slot: dict = field(default_factory=dict)
    se_low: dict = field(default_factory=dict)
    pulses: dict = field(default_factory=dict)
    load_first_edges: list = field(default_factory=list)
    windows: list = field(default_factory=list)
    ending: str = ""
    done_cycle: int = 0

    def add(self, name, cycle):
        self.strobes[name].add(cycle)


def build_timeline(config, chain_length, num_domains, start_cycle, lead_strobe_cycle, plan):
    """Place the events of a session whose lead-in W0 strobe was seen in lead_strobe_cycle.

    Cycle c is the clock period after rising edge c, and a pulse at edge e is listed as e.
    """
    timeline = SessionTimeline(config)
    timeline.pulses = {domain: set() for domain in range(num_domains)}
    timeline.se_low = {domain: set() for domain in range(num_domains)}
    div = config.div
    half = config.half
    window = config.window
    topup = config.mode == MODE_TOPUP
    plan.resolve("start", 0, start_cycle)

    # Place the INIT edges of a window and their strobes
    def add_init(window_start):
        if not topup:
            return
        for word in range(config.init):
            edge = window_start + window - half - 1 - config.init + word
            timeline.add("shift_topup_clear" if word == 0 else "shift_topup_inject", edge - 1)
            timeline.add("chan_strobe", edge - 1)

    # Decide the end of a window at its second sample point
    def window_stops(index, window_start):
        point = window_start + window - half - 2
        plan.resolve("point2", index, point)
        if plan.level(point):
            timeline.add("shift_done", point + 1)
            timeline.ending = f"stop before load {index + 1}"
            timeline.done_cycle = point + 1
            return True
        return False

    # Run the lead-in as a window without capture
    lead_w0 = lead_strobe_cycle + 1
    timeline.add("shift_lead_w0", lead_w0 - 1)
    add_init(lead_w0)
    if window_stops(-1, lead_w0):
        return timeline

    first_edge = lead_w0 + window
    load = 0
    while True:
        # Shift the load
        timeline.load_first_edges.append(first_edge)
        for period in range(chain_length):
            edge = first_edge + period * div
            slice_cycle = edge - half - 1
            timeline.add("shift_slice", slice_cycle)
            timeline.slice_index[slice_cycle] = period
            timeline.add("shift_pulse_early", edge - 2)
            if topup:
                timeline.add("chan_strobe", slice_cycle)
            for domain in range(num_domains):
                timeline.pulses[domain].add(edge)
        timeline.add("shift_slice_first", first_edge - half - 1)
        timeline.add("shift_load_start", first_edge - half - 1)
        plan.resolve("load_start", load, first_edge - half - 1)

        # Sample seq_stop with the last slice
        last_edge = first_edge + (chain_length - 1) * div
        window_start = last_edge + div
        point = last_edge - half - 1
        plan.resolve("point1", load, point)
        if plan.level(point):
            timeline.add("shift_tail_w0", window_start - 1)
            timeline.add("shift_done", window_start + TAIL_CYCLES)
            timeline.ending = f"tail after load {load}"
            timeline.done_cycle = window_start + TAIL_CYCLES
            return timeline

        # Capture window
        timeline.add("shift_window_w0", window_start - 1)
        for domain in config.domains:
            for cycle in range(window_start, window_start + config.se_pre + config.nslot):
                timeline.se_low[domain].add(cycle)
            for slot in range(config.starts[domain], config.starts[domain] + config.counts[domain]):
                timeline.pulses[domain].add(window_start + config.se_pre + slot)
        for slot in range(config.nslot):
            cycle = window_start + config.se_pre + slot - 2
            timeline.add("shift_capture_valid", cycle)
            timeline.capture_slot[cycle] = slot
        add_init(window_start)
        next_edge = window_start + window
        timeline.windows.append((window_start, last_edge, next_edge))
        if window_stops(load, window_start):
            return timeline
        first_edge = next_edge
        load += 1
