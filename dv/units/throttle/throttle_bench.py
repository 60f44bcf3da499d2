"""Throttle unit bench"""

import random
from collections import Counter

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dv.units.throttle.throttle_reference import OUTPUTS, Inputs, ThrottleReference

CLOCK_NS = 10
TOGGLE_SPACING = 8
CODE_HOLD = 4
WARN_MIN = 2
LOGGED_ERRORS = 30

INPUT_PORTS = dict(
    code="mon_temp_code", toggle="mon_temp_toggle", warn="mon_vdd_warn",
    enable="rf_thr_enable", supply_level="rf_thr_supply_level", max_age="rf_thr_max_age",
    th_1="rf_thr_th_1", th_2="rf_thr_th_2", th_3="rf_thr_th_3", th_crit="rf_thr_th_crit",
    hyst="rf_thr_hyst", supply_hold="rf_thr_supply_hold", run_start="seq_run_start",
    thr_run="seq_thr_run", wait="shift_thr_wait")
CONFIG_FIELDS = ("enable", "supply_level", "max_age", "th_1", "th_2", "th_3", "th_crit", "hyst",
                 "supply_hold")
THRESHOLDS = ("th_1", "th_2", "th_3", "th_crit")
RESET_OUTPUTS = dict(code=0, flags=0, critical=0, warn=0, supply_on=0, valid=0, stale=1, level=3,
                     crit_req=0, max_level=0, throttled=0, added=0)

# Inputs that are high for one cycle at a time
PULSES = ("run_start",)


def progress(message):
    print(f"[throttle] {message}", flush=True)


class ProtocolError(Exception):
    """A stimulus that breaks the sensor or register rules, a fault of the bench."""


class ThrottleBench:
    """Drives the unit on the falling edge of clk and compares every output after every
    rising edge with the reference."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.width = len(dut.mon_temp_code)
        self.top = (1 << self.width) - 1
        self.ref = ThrottleReference(self.width)
        self.given = Inputs()
        self.driven = {}
        self.rng = random.Random(seed * 100 + self.width)
        self.cycle = 0
        self.errors = []
        self.compared = 0
        self.last_toggle = -TOGGLE_SPACING
        self.last_warn = -WARN_MIN
        self.in_run = False
        self.observed = {}
        self.boundaries = Counter()
        self.handles = {name: getattr(dut, f"thr_{name}") for name in OUTPUTS}

    # Bring up

    async def start(self):
        """Assert rst_n before the first clock edge, start the clock and release it."""
        dut = self.dut
        dut.clk.value = 0
        dut.rst_n.value = 1
        self.drive(self.given, force=True)
        await Timer(CLOCK_NS, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        self.check_reset_values("before the clock starts")
        await Timer(CLOCK_NS, unit="ns")
        dut.tb_clocks_on.value = 1
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        for _ in range(3):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            self.check_reset_values("while rst_n is low")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.ref.reset()
        self.cycle = 0
        self.observed = {0: self.read_outputs()}
        progress(f"TEMP_WIDTH {self.width}: out of reset")

    # Stimulus

    def drive(self, given, force=False):
        for name, port in INPUT_PORTS.items():
            value = getattr(given, name)
            if force or self.driven.get(name) != value:
                getattr(self.dut, port).value = value
                self.driven[name] = value

    def check_protocol(self, new):
        old = self.given
        if new.toggle != old.toggle:
            if self.cycle - self.last_toggle < TOGGLE_SPACING:
                raise ProtocolError(f"toggle changes {self.cycle - self.last_toggle} cycles apart")
            self.last_toggle = self.cycle
        elif new.code != old.code and self.cycle - self.last_toggle < CODE_HOLD:
            raise ProtocolError(f"code changes {self.cycle - self.last_toggle} cycles after the "
                                "toggle")
        if new.warn != old.warn:
            if self.cycle - self.last_warn < WARN_MIN:
                raise ProtocolError(f"warning changes {self.cycle - self.last_warn} cycles apart")
            self.last_warn = self.cycle
        changed = [name for name in CONFIG_FIELDS if getattr(new, name) != getattr(old, name)]
        if changed and (self.in_run or new.thr_run or new.wait):
            raise ProtocolError(f"{', '.join(changed)} written during a run")
        if new.supply_hold != old.supply_hold and not self.supply_quiet(new):
            raise ProtocolError("SUPPLY_HOLD written while the supply request may be on")
        if (new.thr_run or new.wait) and not new.enable:
            raise ProtocolError("a throttled run with throttling off")
        if new.wait and not new.thr_run:
            raise ProtocolError("a wait cycle outside a throttled run")
        if new.run_start and (new.thr_run or new.wait):
            raise ProtocolError("START accepted inside a run")

    def supply_quiet(self, new):
        s = self.ref.state
        return not (new.warn or self.given.warn or s.warn_meta or s.warn or s.supply_on)

    async def tick(self, **changes):
        """Compare the outputs, drive the inputs of one cycle and step over its rising edge."""
        base = self.given.copy(**{name: 0 for name in PULSES})
        new = base.copy(**changes)
        self.check_protocol(new)
        self.drive(new)
        self.given = new
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.ref.step(new)
        self.note_boundaries()
        await FallingEdge(self.dut.clk)
        self.compare()

    async def idle(self, cycles, **changes):
        for _ in range(cycles):
            await self.tick(**changes)

    async def convert(self, code, settle=TOGGLE_SPACING):
        """Flip the toggle with a new code as soon as the spacing allows, and return the edge
        e0 at which the first synchronizer flop takes it."""
        while self.cycle - self.last_toggle < TOGGLE_SPACING:
            await self.tick()
        e0 = self.cycle + 1
        await self.tick(toggle=self.given.toggle ^ 1, code=code & self.top)
        for _ in range(settle - 1):
            await self.tick()
        return e0

    async def set_warn(self, level):
        """Change the warning as soon as its minimum width allows, and return e0."""
        while self.cycle - self.last_warn < WARN_MIN:
            await self.tick()
        e0 = self.cycle + 1
        await self.tick(warn=level)
        return e0

    async def configure(self, **fields):
        """Change configuration inputs as a register write while idle would, and return the
        edge R after which the unit sees them. Inputs driven in the cycle after edge R are
        those of a register that changed at R."""
        changes = {name: value & self.field_mask(name) for name, value in fields.items()}
        edge = self.cycle
        await self.tick(**changes)
        return edge

    def field_mask(self, name):
        if name in THRESHOLDS or name == "hyst":
            return self.top
        return {"enable": 1, "supply_level": 3, "max_age": 0xFF, "supply_hold": 0xFFFF}.get(
            name, 0xFFFFFFFF)

    def load_added(self, value):
        """Load THR_ADDED of the unit and of the reference, at a falling edge."""
        self.dut.u_throttle.thr_added_q.value = value
        self.ref.state.added = value

    # Reset

    async def reset_pulse(self, cycles, offset_ns, toggle=None, warn=None):
        """Assert rst_n offset_ns after a falling edge, hold it for cycles edges and release it
        at a falling edge."""
        dut = self.dut
        await Timer(offset_ns, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        self.check_reset_values(f"rst_n asserted in cycle {self.cycle}")
        self.ref.reset()
        for index in range(cycles):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            self.check_reset_values(f"rst_n low, edge {index + 1}")
            await FallingEdge(dut.clk)
            if toggle is not None and index == cycles // 2:
                self.given = self.given.copy(toggle=toggle)
                self.drive(self.given)
                self.last_toggle = -TOGGLE_SPACING
            if warn is not None and index == cycles // 2:
                self.given = self.given.copy(warn=warn)
                self.drive(self.given)
                self.last_warn = -WARN_MIN
        dut.rst_n.value = 1
        self.in_run = False
        self.cycle = 0
        self.last_toggle = min(self.last_toggle, -TOGGLE_SPACING)
        self.last_warn = min(self.last_warn, -WARN_MIN)
        self.observed = {0: self.read_outputs()}

    def check_reset_values(self, label):
        outputs = self.read_outputs()
        for name, value in RESET_OUTPUTS.items():
            if outputs[name] != value:
                self.error(f"{label}: thr_{name} is {outputs[name]:#x}, reset value {value:#x}")

    # Comparison

    def read_outputs(self):
        outputs = {}
        for name, handle in self.handles.items():
            value = handle.value
            if not value.is_resolvable:
                outputs[name] = None
            else:
                outputs[name] = value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
        return outputs

    def compare(self):
        outputs = self.read_outputs()
        self.observed[self.cycle] = outputs
        expected = self.ref.outputs()
        self.compared += 1
        for name in OUTPUTS:
            if outputs[name] != expected[name]:
                shown = "X" if outputs[name] is None else f"{outputs[name]:#x}"
                self.error(f"edge {self.cycle}: thr_{name} is {shown}, expected "
                           f"{expected[name]:#x}")

    def error(self, message):
        if len(self.errors) < LOGGED_ERRORS:
            self.dut._log.error(message)
        self.errors.append(message)

    def expect(self, condition, message):
        if not condition:
            self.error(message)
        return condition

    def value_at(self, name, edge):
        """Output of the unit after edge, as observed."""
        return self.observed[edge][name]

    def changed_at(self, name, after, limit):
        """First edge in (after, after + limit] at which the observed output changed."""
        for edge in range(after + 1, min(after + limit, self.cycle) + 1):
            if self.observed[edge][name] != self.observed[edge - 1][name]:
                return edge
        return None

    def rose_at(self, name, after, limit):
        """First edge in (after, after + limit] at which the observed output rose from zero."""
        for edge in range(after + 1, min(after + limit, self.cycle) + 1):
            if self.observed[edge][name] and not self.observed[edge - 1][name]:
                return edge
        return None

    def note_boundaries(self):
        """Count the relations between a newly evaluated code and each threshold."""
        s, given = self.ref.state, self.given
        if s.age != 1 or not s.valid:
            return
        code, hyst = s.code, given.hyst
        kind = "zero" if hyst == 0 else "max" if hyst == self.top else "mid"
        for name in THRESHOLDS:
            threshold = getattr(given, name)
            for relation, hit in (("code = TH", code == threshold),
                                  ("code = TH - 1", code + 1 == threshold),
                                  ("code + HYST = TH", code + hyst == threshold),
                                  ("code + HYST = TH - 1", code + hyst + 1 == threshold)):
                if hit:
                    self.boundaries[(relation, kind)] += 1
            if code == self.top or threshold == self.top:
                self.boundaries[("all ones", kind)] += 1
            if code == 0 or threshold == 0:
                self.boundaries[("zero", kind)] += 1

    def finish(self, label):
        progress(f"TEMP_WIDTH {self.width}, {label}: {self.compared} cycles compared, "
                 f"{len(self.errors)} mismatches")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    # Random stimulus

    def random_code(self):
        """A code near one of the thresholds most of the time."""
        choice = self.rng.random()
        if choice < 0.6:
            anchor = getattr(self.given, self.rng.choice(THRESHOLDS))
            offset = self.rng.choice([0, -1, 1, -2, 2]) - self.rng.choice([0, self.given.hyst])
            return min(max(anchor + offset, 0), self.top)
        if choice < 0.7:
            return self.rng.choice([0, self.top])
        return self.rng.randrange(self.top + 1)

    def random_thresholds(self):
        fields = {}
        for name in THRESHOLDS:
            choice = self.rng.random()
            fields[name] = (self.rng.choice([0, self.top]) if choice < 0.1
                            else self.rng.randrange(self.top + 1))
        if self.rng.random() < 0.5:
            ordered = sorted(fields[name] for name in THRESHOLDS)
            fields.update(zip(THRESHOLDS, ordered))
        fields["hyst"] = self.rng.choice([0, self.top, self.rng.randrange(1, 5),
                                          self.rng.randrange(self.top + 1)])
        return fields
