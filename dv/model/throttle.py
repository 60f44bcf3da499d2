# Shift throttling

from bisect import bisect_right
from dataclasses import dataclass, field
from typing import List, Optional, Tuple

from . import regs, timeline
from .regs import ThrottleConfig, as_globals, as_session, bits

AGE_UNIT = 1024
HOLD_LEVEL = 3
TOGGLE_SPACING = 8
CODE_HOLD = 4
WARN_MIN_CYCLES = 2

# Reset values of the unit's state
RESET_STATE = dict(toggle_first=0, toggle_sync=0, toggle_seen=0, code=0, flags=0, critical=0,
                   warn_first=0, warn_sync=0, supply_on=0, hold_left=0, supply_level=0,
                   valid=0, stale=1, taken=None, level=HOLD_LEVEL, crit_req=0)
TRACED = ("code", "flags", "critical", "warn_sync", "supply_on", "valid", "stale", "level",
          "crit_req")


def normalized(config, width):
    """The configuration as the registers hold it, fields cut to their widths."""
    return ThrottleConfig.from_words(config.words({"TEMP_WIDTH": width}))


def hysteresis_flag(code, threshold, hyst, previous):
    """Set at the threshold, clear once code plus HYST is below it, held between."""
    if code >= threshold:
        return 1
    if code + hyst < threshold:
        return 0
    return previous


def temperature_level(flags):
    """Highest k whose flag k is set, 0 when none is."""
    return flags.bit_length()


@dataclass
class ThrottleTrace:
    """Values after every edge from first_edge to last_edge, reset values before."""

    first_edge: int
    last_edge: int
    values: dict

    def value(self, name, edge):
        if edge < self.first_edge:
            return RESET_STATE[name]
        if edge > self.last_edge:
            raise IndexError(f"edge {edge} is past the trace, which ends at {self.last_edge}")
        return self.values[name][edge - self.first_edge]

    def level(self, edge):
        """Level in force in the cycle that begins at edge."""
        return self.value("level", edge)

    def status(self, edge):
        """THR_STATUS in the cycle that begins at edge."""
        get = lambda name: self.value(name, edge)
        return (get("code") | get("flags") << regs.THR_FLAGS_LSB
                | get("critical") * regs.THR_CRITICAL | get("warn_sync") * regs.THR_WARN
                | get("supply_on") * regs.THR_SUPPLY_ON | get("valid") * regs.THR_VALID
                | get("stale") * regs.THR_STALE | get("level") << regs.THR_LEVEL_LSB
                | get("crit_req") * regs.THR_CRIT_REQ)

    def changes(self, name, first, last):
        """Edges in [first, last] at which a value changes."""
        return [edge for edge in range(max(first, self.first_edge), last + 1)
                if self.value(name, edge) != self.value(name, edge - 1)]

    def thermal_pending(self, after_edge):
        """First edge at which a thermal abort is pending: one edge after the first rise of
        the critical request after after_edge, None when it never rises."""
        for edge in range(max(after_edge + 1, self.first_edge), self.last_edge + 1):
            if self.value("crit_req", edge) and not self.value("crit_req", edge - 1):
                return edge + 1
        return None

    def highest_level(self, first, last):
        return max(self.level(edge) for edge in range(first, last + 1))


class ThrottleUnit:
    """The temperature flags, the supply request and the level in force, edge by edge.

    Edges count clk rising edges. The unit leaves its reset state at first_edge, the
    first edge after the block leaves reset. A conversion is given by e0, the edge at which
    the first synchronizer flop takes the new toggle level, and its code, which the sensor
    sets with the toggle and holds. The toggle level taken at first_edge is the unit's
    starting copy, so a change with e0 at or before first_edge is no conversion and takes no
    code. set_code(E, code) puts a code on the bus from edge E without a toggle change, as a
    sensor may do outside its hold time. A warning change is given by its e0 and new level.
    configure(K, config) gives the register values from the cycle that begins at edge K,
    the edge at which the register file takes the write. toggle_at_reset and code_at_reset
    are the port values that the unit finds when it leaves reset, before the first change
    given here.
    """

    def __init__(self, temp_width=regs.TEMP_WIDTH_DEFAULT, first_edge=0, toggle_at_reset=0,
                 code_at_reset=0):
        if not 6 <= temp_width <= 16:
            raise ValueError(f"TEMP_WIDTH {temp_width} is outside 6 to 16")
        self.width = temp_width
        self.first_edge = first_edge
        self.toggle_at_reset = int(bool(toggle_at_reset))
        self.code_at_reset = code_at_reset
        self.configs: List[Tuple[int, ThrottleConfig]] = []
        self.conversions: List[Tuple[int, int]] = []
        self.bus: List[Tuple[int, int]] = []
        self.warnings: List[Tuple[int, int]] = []

    # Stimulus

    def configure(self, edge, config):
        if self.configs and edge < self.configs[-1][0]:
            raise ValueError(f"configuration at edge {edge} comes before one at {self.configs[-1][0]}")
        self.configs.append((edge, normalized(config, self.width)))

    def config_at(self, edge):
        index = bisect_right([edge for edge, _ in self.configs], edge) - 1
        return self.configs[index][1] if index >= 0 else ThrottleConfig()

    def convert(self, e0, code):
        if self.conversions and e0 - self.conversions[-1][0] < TOGGLE_SPACING:
            raise ValueError(f"toggle changes at {self.conversions[-1][0]} and {e0} are less than "
                             f"{TOGGLE_SPACING} cycles apart")
        self.check_code(code)
        self.conversions.append((e0, code))
        self.set_bus(e0, code)

    def set_code(self, edge, code):
        self.check_code(code)
        self.set_bus(edge, code)

    def check_code(self, code):
        if not 0 <= code < 1 << self.width:
            raise ValueError(f"code {code} does not fit {self.width} bits")

    def set_bus(self, edge, code):
        """Record a bus change and keep every conversion's code on the bus for its hold."""
        before = self.bus
        self.bus = sorted(before + [(edge, code)], key=lambda change: change[0])
        for e0, converted in self.conversions:
            if any(self.code_in(held) != converted for held in range(e0, e0 + CODE_HOLD)):
                self.bus = before
                raise ValueError(f"the code of the conversion at {e0} changes before "
                                 f"{e0 + CODE_HOLD}")

    def warn(self, e0, level):
        if self.warnings and e0 - self.warnings[-1][0] < WARN_MIN_CYCLES:
            raise ValueError(f"the warning changes at {self.warnings[-1][0]} and {e0}")
        self.warnings.append((e0, int(bool(level))))

    # Port values as the first synchronizer flops and the code register sample them

    def toggle_in(self, edge):
        changes = bisect_right([e0 for e0, _ in self.conversions], edge)
        return (self.toggle_at_reset + changes) % 2

    def code_in(self, edge):
        index = bisect_right([at for at, _ in self.bus], edge) - 1
        return self.bus[index][1] if index >= 0 else self.code_at_reset

    def warn_in(self, edge):
        index = bisect_right([e0 for e0, _ in self.warnings], edge) - 1
        return self.warnings[index][1] if index >= 0 else 0

    # Edge by edge

    def step(self, state, edge):
        """State after edge from the state after edge - 1."""
        config = self.config_at(edge - 1)
        old = state
        new = dict(old)

        # Synchronize the toggle and take the code two edges after its change
        # The level taken at the first edge is the starting copy, which takes no code.
        new["toggle_first"] = self.toggle_in(edge)
        new["toggle_sync"] = old["toggle_first"]
        new["toggle_seen"] = old["toggle_sync"]
        if edge == self.first_edge:
            new["toggle_sync"] = new["toggle_seen"] = new["toggle_first"]
        elif old["toggle_sync"] != old["toggle_seen"]:
            new["code"] = self.code_in(edge) & bits(self.width)
            new["valid"] = 1
            new["taken"] = edge

        # Compare the code held in the previous cycle, once a conversion has been taken
        flags, critical = 0, 0
        if old["valid"]:
            for k, threshold in enumerate(config.thresholds()):
                previous = (old["flags"] >> k) & 1
                flags |= hysteresis_flag(old["code"], threshold, config.hyst, previous) << k
            critical = hysteresis_flag(old["code"], config.th_crit, config.hyst, old["critical"])
        new["flags"], new["critical"] = flags, critical
        aged = config.max_age and old["taken"] is not None \
            and edge - 1 - old["taken"] >= AGE_UNIT * config.max_age
        new["stale"] = int(not old["valid"] or bool(aged))

        # Synchronize the warning and hold the supply request after it falls
        new["warn_first"] = self.warn_in(edge)
        new["warn_sync"] = old["warn_first"]
        if old["warn_sync"]:
            new["supply_on"], new["hold_left"] = 1, config.supply_hold
        elif old["hold_left"]:
            new["supply_on"], new["hold_left"] = 1, old["hold_left"] - 1
        else:
            new["supply_on"], new["hold_left"] = 0, 0
        new["supply_level"] = config.supply_level

        # Level in force and critical request from the previous cycle's state
        hot = old["critical"] or old["stale"]
        supply = old["supply_level"] if old["supply_on"] else 0
        new["level"] = HOLD_LEVEL if hot else max(temperature_level(old["flags"]), supply)
        new["crit_req"] = int(bool(config.enable and hot))
        return new

    def trace(self, last_edge):
        state = dict(RESET_STATE)
        values = {name: [] for name in TRACED}
        for edge in range(self.first_edge, last_edge + 1):
            state = self.step(state, edge)
            for name in TRACED:
                values[name].append(state[name])
        return ThrottleTrace(self.first_edge, last_edge, values)


# Throttled shift periods


@dataclass
class Spacing:
    """Cycle counts of an unthrottled run that the pattern timeline leaves to the design:
    START to the first shift pulse, the end of each session's filler load (its W0) to the
    next session's first shift pulse, and the end of the last filler load to the stop of
    the exit. Throttling keeps every one of them."""

    lead: int
    gaps: List[int]
    tail: int

    @classmethod
    def measure(cls, start_edge, anchors, stop_edge, timelines, patterns):
        """From the observed START edge, first shift pulse of every session and stop edge of
        an unthrottled run."""
        ends = [anchor + count * line.period + line.w0
                for anchor, line, count in zip(anchors, timelines, patterns)]
        gaps = [anchor - end for anchor, end in zip(anchors[1:], ends)]
        return cls(anchors[0] - start_edge, gaps, stop_edge - ends[-1])


@dataclass
class LoadSchedule:
    """One load: its shift pulses, the slice edge S and the wait cycles of every period that
    ended, and W0."""

    index: int
    pulses: List[int] = field(default_factory=list)
    slice_edges: List[int] = field(default_factory=list)
    waits: List[int] = field(default_factory=list)
    w0: Optional[int] = None
    captured: bool = False


@dataclass
class SessionSchedule:
    """Edges of one session. end is "ran", "tail" (an abort turned a window into the tail),
    "between" (an abort ended it before a load), "cut" (an abort in a wait cycle) or "held"
    (still held at the horizon). last_load is the load after which an abort took effect,
    as LbistModel.run takes it."""

    index: int
    timeline: timeline.LoadTimeline
    anchor: int
    loads: List[LoadSchedule] = field(default_factory=list)
    end: str = "ran"
    last_load: Optional[int] = None
    stop: Optional[int] = None
    cut_edge: Optional[int] = None

    @property
    def added(self):
        return sum(sum(load.waits) for load in self.loads)

    def shift_pulses(self):
        return [edge for load in self.loads for edge in load.pulses]

    def capture_pulses(self, domain):
        line = self.timeline
        offsets = [edge - line.w0 for edge in line.capture_pulses(domain)]
        return [load.w0 + offset for load in self.loads if load.captured for offset in offsets]

    def clock_edges(self, domain):
        """Absolute cut_clk pulse edges of one domain over the session. In a run of one
        domain every other domain pulses at each edge from the anchor to the last pulse of
        the domain under test."""
        line = self.timeline
        if line.free_running(domain):
            own = self.clock_edges(line.scope_domain)
            return list(range(self.anchor, max(own) + 1)) if own else []
        return sorted(self.shift_pulses() + self.capture_pulses(domain))

    def se_changes(self, domain):
        """(edge, value) of cut_se around each captured window."""
        line = self.timeline
        if domain not in line.domains:
            return []
        rise = line.se_rise(domain) - line.w0
        changes = []
        for load in self.loads:
            if load.captured:
                changes += [(load.w0, 0), (load.w0 + rise, 1)]
        return changes

    def slice_edges(self, load):
        """Edge that presents each slice of a load: P(0) - H for slice 0, then S of the
        period before."""
        schedule = self.loads[load]
        return [schedule.pulses[0] - self.timeline.half] + schedule.slice_edges[:len(schedule.pulses) - 1]


@dataclass
class ThrottledRun:
    sessions: List[SessionSchedule]
    stop: Optional[int]
    abort: Optional[Tuple[int, int, str]] = None
    cut_edge: Optional[int] = None

    @property
    def added(self):
        return min(sum(session.added for session in self.sessions), bits(32))

    @property
    def session_end(self):
        """Z, the edge at which the session ends after an abort in a wait cycle."""
        return None if self.cut_edge is None else self.cut_edge + 2

    def thr_run(self, max_level):
        """THR_RUN for the highest level in force of the run."""
        return (max_level & 3) | (regs.THR_THROTTLED if self.added else 0)


def schedule_run(run, sessions, params, start_edge, spacing, level, config, applies,
                 pending=None, source="thermal", horizon=None):
    """Edges of every session of a run from its START edge.

    level(edge) is the level in force in the cycle that begins at edge, config the throttle
    configuration (its gaps), applies whether throttling applies to the run. pending is
    the first edge at which an abort of source is pending, None for none. Periods that hold
    beyond horizon end the schedule with "held".
    """
    g = as_globals(run)
    sessions = [as_session(s) for s in sessions]
    result = ThrottledRun([], None)
    anchor = start_edge + spacing.lead
    for index in range(g.sessions):
        line = timeline.LoadTimeline.for_session(g, sessions[index], params)
        session = schedule_session(index, line, sessions[index].patterns, anchor, level, config,
                                   applies, pending, horizon, spacing.tail)
        result.sessions.append(session)
        if session.end != "ran":
            result.stop = session.stop
            if session.end == "held":
                return result
            result.abort = (index, session.last_load, source)
            result.cut_edge = session.cut_edge
            return result
        if index + 1 < g.sessions:
            anchor = session.loads[-1].w0 + spacing.gaps[index]
        else:
            result.stop = session.stop
    return result


def schedule_session(index, line, patterns, anchor, level, config, applies, pending, horizon,
                     tail):
    """Edges of one session from its first shift pulse (see schedule_run)."""
    session = SessionSchedule(index, line, anchor)
    half, length = line.half, line.length
    aborting = lambda edge: pending is not None and pending <= edge

    # Decide before load 0
    if aborting(anchor - half - 2):
        session.end, session.last_load = "between", -1
        return session

    pulse = anchor
    for j in range(patterns + 1):
        load = LoadSchedule(j)
        session.loads.append(load)
        to_tail = False
        for t in range(length):
            load.pulses.append(pulse)
            s0 = pulse + half
            s = s0 + (config.gap(level(pulse)) if applies else 0)

            # Hold before the slice edge while the level is 3
            while applies and level(s - 1) >= HOLD_LEVEL:
                if pending is not None and max(pending, s0 - 1) <= s - 2:
                    break
                if horizon is not None and s > horizon:
                    session.end = "held"
                    return session
                s += 1

            # End the session in a wait cycle with an abort pending
            if pending is not None and s > s0 and max(pending, s0 - 1) <= s - 2:
                cut = max(pending, s0 - 1)
                load.waits.append(cut - s0 + 2)
                session.end, session.cut_edge = "cut", cut
                session.last_load, session.stop = j - 1, cut + 3
                return session
            load.slice_edges.append(s)
            load.waits.append(s - s0)

            # Turn the following window into the tail
            if t == length - 2 and aborting(s - 1):
                to_tail = True
            pulse = s + half
        load.w0 = pulse

        # End after the filler load or after an abort in the load
        if j == patterns or to_tail:
            session.stop = load.w0 + tail
            if j < patterns or to_tail:
                session.end, session.last_load = "tail", j
            return session

        # Capture and decide before the next load
        load.captured = True
        pulse = load.w0 + line.window
        if aborting(pulse - half - 2):
            session.end, session.last_load = "between", j
            return session
    return session


def pulse_periods(pulses, w0):
    """Length of every shift period of a load: pulse to pulse, and the last to W0."""
    edges = list(pulses) + [w0]
    return [b - a for a, b in zip(edges, edges[1:])]
