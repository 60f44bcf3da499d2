"""Cycle reference of the throttle unit"""

from dataclasses import dataclass, fields, replace

AGE_UNIT = 1024
MAX_AGE_FIELD = 255
ADDED_MAX = 0xFFFFFFFF
HOLD_LEVEL = 3


@dataclass
class Inputs:
    """Every input of bdf_throttle during one cycle, sampled at the edge that ends it."""

    code: int = 0
    toggle: int = 0
    warn: int = 0
    enable: int = 0
    supply_level: int = 0
    max_age: int = 0
    th_1: int = 0
    th_2: int = 0
    th_3: int = 0
    th_crit: int = 0
    hyst: int = 0
    supply_hold: int = 0
    run_start: int = 0
    thr_run: int = 0
    wait: int = 0

    def copy(self, **changes):
        return replace(self, **changes)


@dataclass
class State:
    """Registers after one edge. The first group are the unit's outputs under their port
    names without the thr_ prefix."""

    code: int = 0
    flags: int = 0
    critical: int = 0
    warn: int = 0
    supply_on: int = 0
    valid: int = 0
    stale: int = 1
    level: int = HOLD_LEVEL
    crit_req: int = 0
    max_level: int = 0
    throttled: int = 0
    added: int = 0

    # Synchronizers, the edge detector, the age and the supply hold
    toggle_meta: int = 0
    toggle_sync: int = 0
    toggle_seen: int = 0
    toggle_copied: int = 0
    warn_meta: int = 0
    age: int = 0
    hold_count: int = 0
    supply_level: int = 0


OUTPUTS = ("code", "flags", "critical", "warn", "supply_on", "valid", "stale", "level",
           "crit_req", "max_level", "throttled", "added")


def hysteresis_flag(flag, code, threshold, hyst):
    """Set at or above the threshold, clear when code plus HYST is below it, else kept.

    Python integers do not wrap, which gives the one bit wider sum of the specification.
    """
    if code >= threshold:
        return 1
    if code + hyst < threshold:
        return 0
    return flag


def temperature_level(flags):
    """Highest k whose flag is set, whatever the order of the thresholds."""
    for k in (3, 2, 1):
        if (flags >> (k - 1)) & 1:
            return k
    return 0


class ThrottleReference:
    """Steps the unit's registers once per clk edge from the Levels and Event timing tables."""

    def __init__(self, width):
        self.width = width
        self.mask = (1 << width) - 1
        self.state = State()

    def reset(self):
        self.state = State()

    def outputs(self):
        return {name: getattr(self.state, name) for name in OUTPUTS}

    def step(self, given):
        """Advance over the edge that ends a cycle with inputs given, and return the outputs
        after it."""
        s = self.state
        n = State(**{item.name: getattr(s, item.name) for item in fields(State)})
        code_in = given.code & self.mask

        # Synchronize the toggle and take the code two edges after it changes
        # The level taken at the first edge after reset is the starting copy, not a change.
        n.toggle_meta = given.toggle & 1
        n.toggle_sync = s.toggle_meta
        n.toggle_seen = s.toggle_sync
        if not s.toggle_copied:
            n.toggle_sync = n.toggle_seen = n.toggle_meta
            n.toggle_copied = 1
        if s.toggle_sync != s.toggle_seen:
            n.code = code_in
            n.valid = 1
            n.age = 0
        else:
            n.age = min(s.age + 1, AGE_UNIT * MAX_AGE_FIELD + 1)

        # Flags and critical flag from the code taken
        # They stay clear until the first conversion, so THR_STATUS shows its reset value
        # after rst_n although every threshold resets to zero, which the code 0 would meet.
        n.flags, n.critical = 0, 0
        if s.valid:
            thresholds = (given.th_1, given.th_2, given.th_3)
            for k, threshold in enumerate(thresholds):
                flag = hysteresis_flag((s.flags >> k) & 1, s.code, threshold & self.mask,
                                       given.hyst & self.mask)
                n.flags |= flag << k
            n.critical = hysteresis_flag(s.critical, s.code, given.th_crit & self.mask,
                                         given.hyst & self.mask)

        # Stale state
        aged = given.max_age != 0 and s.age >= AGE_UNIT * given.max_age
        n.stale = int(not s.valid or aged)

        # Supply request with its hold after the warning falls
        n.warn_meta = given.warn & 1
        n.warn = s.warn_meta
        if s.warn:
            n.supply_on, n.hold_count = 1, 0
        elif s.supply_on:
            n.supply_on = int(s.hold_count != given.supply_hold)
            n.hold_count = s.hold_count + 1
        else:
            n.hold_count = 0
        n.supply_level = given.supply_level & 3

        # Level in force and critical request
        if s.critical or s.stale:
            n.level = HOLD_LEVEL
        else:
            n.level = max(temperature_level(s.flags), s.supply_level if s.supply_on else 0)
        n.crit_req = int(bool(given.enable) and bool(s.critical or s.stale))

        # Counters of the run
        if given.run_start:
            n.max_level, n.throttled, n.added = 0, 0, 0
        else:
            if given.thr_run:
                n.max_level = max(s.max_level, s.level)
            if given.wait:
                n.throttled = 1
                n.added = min(s.added + 1, ADDED_MAX)

        self.state = n
        return self.outputs()
