# Shift throttling tests

import cocotb
from cocotb.triggers import Timer
import pyuvm

from dv.model import config_check, regs, throttle, timeline
from dv.model.build_params import domain_tables
from dv.model.regs import Globals, ThrottleConfig
from dv.top.jtag_agent import STATUS_DONE
from dv.top.jtag_tests import JtagTest
from dv.top.run_check import RunChecker, SessionPlan
from dv.top.tb_env import (CLOCK_PERIOD_PS, HALF_PERIOD_PS, RegisterMirror, current_cycle,
                           edge_time, read_value, wait_cycles, wait_until)
from dv.top import top_tests
from dv.top.top_tests import SIM_TIMEOUT_MS, BdfTest
from dv.top.twin_tests import TwinTest

# Thresholds well inside every TEMP_WIDTH from 6 bits
TH_1, TH_2, TH_3, TH_CRIT, HYST = 10, 20, 30, 40, 3
CODE_OF_LEVEL = {0: 2, 1: 12, 2: 22, 3: 32}
CODE_CRITICAL = 45
BASE_CONFIG = ThrottleConfig(enable=1, gap_1=3, gap_2=7, th_1=TH_1, th_2=TH_2, th_3=TH_3,
                             th_crit=TH_CRIT, hyst=HYST, supply_level=2, supply_hold=20)
FIRST_CONVERSION_GAP = 12
TIMEOUT_UNIT = 1024

# The reset synchronizer lets go at the second edge after rst_n rises, and the unit's
# flops take their first values at the edge after that
RESET_RELEASE_EDGES = 3


class ThrottleChecker(RunChecker):
    """Timeline checks of a throttled run. The load and unload data are covered by the
    signatures and result records, so only the cut_si edges are compared here."""

    def check_scan_data(self, plan, report, pulse_edges, on_edge, last_edge):
        allowed = set()
        for session_plan in plan.sessions:
            schedule = session_plan.schedule
            for index in range(len(schedule.loads)):
                allowed.update(schedule.slice_edges(index))
        for time_ps, _, _ in self.cut.logs["cut_si"].changes(edge_time(on_edge),
                                                             edge_time(last_edge)):
            edge = time_ps // edge_time(1)
            if time_ps % edge_time(1) or edge not in allowed and not self.outside_loads(plan, edge):
                report.error(f"cut_si changed at {time_ps} ps, not at a slice edge")
                return

    @staticmethod
    def outside_loads(plan, edge):
        """An edge outside every load's slice range, where the filler data may settle."""
        for session_plan in plan.sessions:
            for load in session_plan.schedule.loads:
                first = load.pulses[0] - session_plan.timeline.half
                if first <= edge <= (load.w0 if load.w0 is not None else edge):
                    return False
        return True

    def measure(self, plan, report, observed):
        pass


class ThrottledSessionPlan(SessionPlan):
    """A session plan whose edges come from the throttle schedule, relative to its anchor."""

    def __init__(self, index, session, load_timeline, schedule, last_load=None,
                 last_window=False):
        super().__init__(index, session, load_timeline, last_load, last_window)
        self.schedule = schedule

    def clock_edges(self, domain):
        return [edge - self.schedule.anchor for edge in self.schedule.clock_edges(domain)]

    def se_changes(self, domain):
        return [(edge - self.schedule.anchor, value)
                for edge, value in self.schedule.se_changes(domain)]


class ThrottleTest(BdfTest):
    """Drives the monitor ports, keeps the throttle unit model in step and checks throttled
    runs against the schedule."""

    def build_phase(self):
        super().build_phase()
        self.width = self.params.get("TEMP_WIDTH", regs.TEMP_WIDTH_DEFAULT)
        self.unit = throttle.ThrottleUnit(self.width)
        self.words = {}
        self.toggle = 0

    def connect_phase(self):
        super().connect_phase()
        self.throttle_checker = ThrottleChecker(self.env.cut, self.params)

    # Monitor stimulus

    async def drive_at(self, e0, action):
        """Change a monitor port on the falling edge before e0, so that e0 takes it."""
        await wait_until(edge_time(e0) - HALF_PERIOD_PS)
        action()

    def convert(self, e0, code):
        """Plan a conversion whose toggle change the first synchronizer flop takes at e0."""
        self.unit.convert(e0, code)
        dut = cocotb.top

        def change():
            dut.mon_temp_code.value = code
            self.toggle ^= 1
            dut.mon_temp_toggle.value = self.toggle
        return cocotb.start_soon(self.drive_at(e0, change))

    def change_code(self, edge, code):
        """Put a new code on the bus without a toggle change, first sampled at edge."""
        self.unit.set_code(edge, code)
        dut = cocotb.top

        def change():
            dut.mon_temp_code.value = code
        return cocotb.start_soon(self.drive_at(edge, change))

    def warn(self, e0, level):
        self.unit.warn(e0, level)
        dut = cocotb.top

        def change():
            dut.mon_vdd_warn.value = level
        return cocotb.start_soon(self.drive_at(e0, change))

    async def settle(self, code):
        """One conversion now, and wait until the level in force follows it."""
        e0 = current_cycle() + 3
        self.convert(e0, code)
        await wait_cycles(e0 + FIRST_CONVERSION_GAP - current_cycle())

    async def configure(self, config):
        """Write the configuration words and follow each in the model from the edge that takes it."""
        for address, value in regs.throttle_writes(config, self.params):
            transfer = await self.regs.write(address, value)
            self.expect(not transfer.pslverr, f"write of {address:#x} refused")
            self.words[address] = value
            self.unit.configure(transfer.complete_edge - 1, ThrottleConfig.from_words(self.words))

    def config(self):
        return throttle.normalized(ThrottleConfig.from_words(self.words), self.width)

    async def check_status(self, label):
        """Read THR_STATUS where the model holds it still and compare."""
        transfer = await self.regs.access(False, regs.THR_STATUS)
        edge = transfer.complete_edge
        trace = self.unit.trace(edge + 1)
        values = {trace.status(e) for e in range(edge - 3, edge + 1)}
        if len(values) != 1:
            self.fail(f"{label}: THR_STATUS changes around the read at {edge}")
            return
        expected = values.pop()
        if self.expect(transfer.prdata == expected,
                       f"{label}: THR_STATUS {transfer.prdata:#010x}, expected {expected:#010x}"):
            self.progress(f"{label}: THR_STATUS {expected:#010x} as modelled")

    # Runs

    def timelines(self, run, sessions):
        return [timeline.LoadTimeline.for_session(run, s, self.params)
                for s in sessions[:run.sessions]]

    async def spacing_of(self, run, sessions, label):
        """Run unthrottled once and take the cycle counts that throttling keeps."""
        self.with_goldens(run, sessions)
        result, report = await self.run_and_check(run, sessions, f"{label} unthrottled")
        return throttle.Spacing.measure(self.last_start, report.anchors, report.stop_edge,
                                        self.timelines(run, sessions),
                                        [s.patterns for s in sessions[:run.sessions]])

    async def start(self):
        self.last_start = await super().start()
        return self.last_start

    def at_start(self, start_edge):
        """What the check sees at START, from the model."""
        trace = self.unit.trace(start_edge)
        config = self.unit.config_at(start_edge)
        return config_check.ThrottleAtStart(bool(config.enable),
                                            bool(trace.value("critical", start_edge)),
                                            bool(trace.value("stale", start_edge)))

    async def throttled_run(self, run, sessions, spacing, label, stimulus=None,
                            source="thermal", pending=None):
        """Program and start a run, drive stimulus(start_edge), check every edge against the
        schedule and every result against the model. pending(start_edge) gives the candidate
        edges at which a key, timeout or TAP abort is pending."""
        self.with_goldens(run, sessions)
        await self.program(run, sessions)
        start_edge = await self.start()
        if stimulus is not None:
            await stimulus(start_edge)
        bound = 4 * self.run_cycles(run, sessions) + 4096
        idle_edge = await self.wait_idle(bound)
        horizon = max(idle_edge, start_edge + bound)
        trace = self.unit.trace(horizon + 64)
        config = self.unit.config_at(start_edge)
        applies = config_check.throttle_applies(run, sessions, config.enable)

        # Schedule the run for every candidate abort edge, the thermal one from the model
        candidates = pending(start_edge) if pending else [None]
        if source == "thermal":
            candidates = [trace.thermal_pending(start_edge)] if config.enable else [None]
        observed_stop = self.observed_stop(start_edge, idle_edge)
        schedules = [throttle.schedule_run(run, sessions, self.params, start_edge, spacing,
                                           trace.level, config, applies, pending=edge,
                                           source=source, horizon=horizon)
                     for edge in candidates]
        matching = [s for s in schedules if s.stop == observed_stop] or schedules[:1]
        schedule = matching[0]
        if len(candidates) > 1:
            self.progress(f"{label}: abort pending at one of {candidates}, the stop at "
                          f"{observed_stop} matches {len(matching) if schedule.stop == observed_stop else 0}")

        # Model the records and the throttle counters
        abort = None
        if schedule.abort is not None:
            abort = schedule.abort
        result = self.model.run(run, sessions, self.cut_model, abort=abort)
        result.thr_added = schedule.added
        core = [session.anchor for session in schedule.sessions]
        low = trace.highest_level(core[0], schedule.stop or idle_edge) if applies else 0
        high = trace.highest_level(start_edge + 1, idle_edge) if applies else 0
        result.thr_run = schedule.thr_run(low)

        # Compare the timeline
        plans = []
        for session in schedule.sessions:
            window = session.end == "tail"
            last = session.last_load if session.end != "ran" else None
            plans.append(ThrottledSessionPlan(session.index, sessions[session.index],
                                              session.timeline, session, last, window))
        plan = self.plan(run, sessions, result, start_edge)
        plan.sessions, plan.aborted = plans, abort is not None
        report = self.throttle_checker.check(plan, current_cycle())
        for session, anchor in zip(schedule.sessions, report.anchors):
            self.expect(anchor == session.anchor,
                        f"{label}: session {session.index} began at {anchor}, expected {session.anchor}")
        self.expect(report.stop_edge == schedule.stop,
                    f"{label}: stop at {report.stop_edge}, expected {schedule.stop}")
        if abort is not None:
            self.progress(f"{label}: abort in session {abort[0]} after load {abort[1]}, "
                          f"end {schedule.sessions[-1].end}, Z {schedule.session_end}")

        # Read the counters and every result back
        run_word = await self.regs.read(regs.THR_RUN)
        if low != high:
            self.expect(low <= run_word & 3 <= high,
                        f"{label}: THR_RUN level {run_word & 3}, expected {low} to {high}")
            result.thr_run = schedule.thr_run(run_word & 3)
        await self.check_results(plan, report, label)
        await self.read_counters()
        self.progress(f"{label}: START at {start_edge}, stop at {report.stop_edge}, "
                      f"{schedule.added} cycles added, {len(report.errors)} timeline errors")
        return schedule, result

    async def read_counters(self):
        """Read THR_RUN and THR_ADDED while idle, where the scoreboard compares them."""
        for address in (regs.THR_RUN, regs.THR_ADDED):
            await self.regs.read(address)

    def observed_stop(self, start_edge, idle_edge):
        """Edge at which every cut_se fell last, None if they never did."""
        log = self.env.cut["cut_se"]
        falls = [t // edge_time(1) for t, old, new in
                 log.changes(edge_time(start_edge), edge_time(idle_edge)) if old and not new]
        return falls[-1] if falls else None

    def run_config(self, div_sel=0, patterns=2, sessions=1, **fields):
        run = Globals(sessions=sessions, seeds=self.random_seeds(), div_sel=div_sel,
                      timeout=fields.pop("timeout", 16), **fields)
        return run, [self.session(patterns=patterns) for _ in range(sessions)]


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleLevelTest(ThrottleTest):
    """Every constant level at DIV 2, and level 3 released at a known edge."""

    divs = (0,)

    async def scenario(self):
        await self.configure(BASE_CONFIG)
        for div_sel in self.divs:
            run, sessions = self.run_config(div_sel=div_sel)
            await self.settle(CODE_OF_LEVEL[0])
            spacing = await self.spacing_of(run, sessions, f"DIV {run.div}")
            for level in (0, 1, 2):
                await self.settle(CODE_OF_LEVEL[level])
                schedule, _ = await self.throttled_run(run, sessions, spacing,
                                                       f"DIV {run.div} level {level}")
                periods = {b - a for s in schedule.sessions for load in s.loads
                           for a, b in zip(load.pulses, load.pulses[1:] + [load.w0])}
                self.expect(periods == {run.div + BASE_CONFIG.gap(level)},
                            f"level {level}: periods {sorted(periods)}")

            # Hold load 0 at level 3 and release it at a known edge
            await self.settle(CODE_OF_LEVEL[3])

            async def release(start_edge):
                edge = start_edge + spacing.lead + 40 * run.div
                self.convert(edge, CODE_OF_LEVEL[1])
                self.release_edge = edge + 4
            schedule, _ = await self.throttled_run(run, sessions, spacing,
                                                   f"DIV {run.div} level 3 released",
                                                   stimulus=release)
            release = self.release_edge
            first = schedule.sessions[0].loads[0].pulses
            self.expect(release + 1 + run.div // 2 in first,
                        f"no shift pulse at R + 1 + H = {release + 1 + run.div // 2}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleDivTest(ThrottleLevelTest):
    """The same at DIV 4 and 8."""

    divs = (1, 2)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleChangeTest(ThrottleTest):
    """Level changes at a shift pulse, inside a period, in a capture window, in the last
    period of the session and during the exit, with the warning and its hold."""

    async def scenario(self):
        await self.configure(BASE_CONFIG)
        run, sessions = self.run_config(div_sel=1, patterns=2)
        await self.settle(CODE_OF_LEVEL[0])
        spacing = await self.spacing_of(run, sessions, "changes")
        line = self.timelines(run, sessions)[0]
        anchor_of = lambda start: start + spacing.lead

        # Change at a shift pulse and inside a period, unthrottled timing before
        async def pulse_and_period(start_edge):
            anchor = anchor_of(start_edge)
            self.convert(anchor + 10 * line.div - 4, CODE_OF_LEVEL[2])
            self.convert(anchor + 30 * line.div + 1 - 4, CODE_OF_LEVEL[1])
        await self.throttled_run(run, sessions, spacing, "at a pulse and inside a period",
                                 stimulus=pulse_and_period)

        # Rise to level 3 inside the capture window of load 0, fall at the next load
        await self.settle(CODE_OF_LEVEL[0])

        async def in_window(start_edge):
            w0 = anchor_of(start_edge) + line.w0
            self.convert(w0 - 3, CODE_OF_LEVEL[3])
            self.convert(w0 + 20, CODE_OF_LEVEL[0])
        await self.throttled_run(run, sessions, spacing, "in a capture window",
                                 stimulus=in_window)

        # Level 2 from the last period of the session through the exit
        async def last_period(start_edge):
            last = anchor_of(start_edge) + 2 * line.period + line.w0 - line.div
            self.convert(last - 4, CODE_OF_LEVEL[2])
            self.convert(last + 30, CODE_OF_LEVEL[3])
        await self.throttled_run(run, sessions, spacing, "last period and exit",
                                 stimulus=last_period)
        await self.settle(CODE_OF_LEVEL[0])

        # Warning with its hold at SUPPLY_LEVEL 2 inside load 1
        async def warning(start_edge):
            anchor = anchor_of(start_edge)
            self.warn(anchor + line.period + 5, 1)
            self.warn(anchor + line.period + 25, 0)
        await self.throttled_run(run, sessions, spacing, "warning", stimulus=warning)
        await self.check_status("after the warning")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleAbortTest(ThrottleTest):
    """The critical flag and the ABORT key in a held period, and the stale code mid-run."""

    async def scenario(self):
        config = ThrottleConfig(**{**BASE_CONFIG.__dict__, "max_age": 1})
        await self.configure(BASE_CONFIG)
        run, sessions = self.run_config(div_sel=0, patterns=3, irq_en=regs.STICKY_THERMAL)
        await self.settle(CODE_OF_LEVEL[0])
        spacing = await self.spacing_of(run, sessions, "aborts")
        line = self.timelines(run, sessions)[0]

        # Critical code while a load holds at level 3
        await self.settle(CODE_OF_LEVEL[1])

        async def critical(start_edge):
            hold = start_edge + spacing.lead + line.period + 20
            self.convert(hold, CODE_OF_LEVEL[3])
            self.convert(hold + 40, CODE_CRITICAL)
        schedule, result = await self.throttled_run(run, sessions, spacing,
                                                    "critical in a held period",
                                                    stimulus=critical)
        self.expect(schedule.cut_edge is not None, "the thermal abort missed the held period")
        self.expect(result.abort_source == regs.ABORT_THERMAL, "abort source is not thermal")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        await self.settle(CODE_OF_LEVEL[0])

        # ABORT key while load 0 holds at level 3, pending one or two edges after the key
        await self.settle(CODE_OF_LEVEL[3])
        access = await self.access_edges()
        key_offset = spacing.lead + 80

        async def key(start_edge):
            await self.abort_taken_at(start_edge + key_offset, access, "key")
        await self.throttled_run(run, sessions, spacing, "key in a held period", stimulus=key,
                                 source="key",
                                 pending=lambda start: [start + key_offset + d for d in (1, 2)])
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

        # Timeout of 1024 cycles while load 0 holds, counted from the edge that accepts START
        timed, timed_sessions = self.run_config(div_sel=0, patterns=3, timeout=1,
                                                irq_en=regs.STICKY_TIMEOUT)
        await self.throttled_run(timed, timed_sessions, spacing, "timeout in a held period",
                                 source="timeout",
                                 pending=lambda start: [start - 1 + TIMEOUT_UNIT + d
                                                        for d in (0, 1)])
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

        # Code goes stale in the middle of a run
        run_long, sessions_long = self.run_config(div_sel=2, patterns=1)
        await self.settle(CODE_OF_LEVEL[0])
        spacing_long = await self.spacing_of(run_long, sessions_long, "stale")
        await self.configure(config)
        await self.settle(CODE_OF_LEVEL[1])
        schedule, result = await self.throttled_run(run_long, sessions_long, spacing_long,
                                                    "stale mid-run")
        self.expect(result.abort_source == regs.ABORT_THERMAL,
                    f"a code older than {throttle.AGE_UNIT * config.max_age} cycles did not "
                    "abort the run")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        await self.configure(BASE_CONFIG)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleCheckTest(ThrottleTest):
    """Codes 29 to 31, START before the first conversion and the live status."""

    async def refused(self, run, sessions, label, expected_code):
        self.with_goldens(run, sessions)
        await self.program(run, sessions)
        start_edge = await self.start()
        throttle_state = self.at_start(start_edge - 1)
        result = self.model.run(run, sessions, self.cut_model, throttle=throttle_state)
        self.expect(result.error_code == expected_code,
                    f"{label}: model gives code {result.error_code}, the case needs {expected_code}")
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge, entered=False)
        await self.finish(plan, label)
        await self.read_counters()
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

    async def scenario(self):
        # START before the first conversion after rst_n
        await self.configure(BASE_CONFIG)
        await self.check_status("before the first conversion")
        run, sessions = self.run_config()
        await self.refused(run, sessions, "no conversion yet", config_check.THR_STALE)

        # Walk the code across every threshold and its hysteresis edge
        for threshold in (TH_1, TH_2, TH_3, TH_CRIT):
            for code in (threshold - 1, threshold, threshold - HYST, threshold - HYST - 1):
                await self.settle(code)
                await self.check_status(f"code {code} at threshold {threshold}")
        await self.settle(CODE_CRITICAL)
        await self.check_status("critical")
        await self.refused(run, sessions, "critical flag", config_check.THR_CRITICAL)
        await self.settle(CODE_OF_LEVEL[0])
        await self.check_status("cool")
        run_zero, sessions_zero = self.run_config(timeout=0)
        await self.refused(run_zero, sessions_zero, "no timeout", config_check.THR_TIMEOUT)

        # Stale after TEMP_MAX_AGE
        aged = ThrottleConfig(**{**BASE_CONFIG.__dict__, "max_age": 1})
        await self.configure(aged)
        await self.settle(CODE_OF_LEVEL[0])
        await wait_cycles(throttle.AGE_UNIT + 8)
        await self.check_status("stale")
        await self.refused(run, sessions, "stale code", config_check.THR_STALE)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleSensorClockTest(ThrottleTest):
    """A sensor on a free-running clock of its own, which is never in step with clk. The
    edge of every change is uncertain, so only the signatures, the records and the period
    rules are checked."""

    SENSOR_PERIOD_PS = 23_750
    TICKS_PER_CONVERSION = 9
    CODES = (CODE_OF_LEVEL[0], CODE_OF_LEVEL[1], CODE_OF_LEVEL[2], CODE_OF_LEVEL[1])

    async def sensor(self, stop):
        dut = cocotb.top
        index = 0
        while not stop["done"]:
            await Timer(self.SENSOR_PERIOD_PS * self.TICKS_PER_CONVERSION, unit="ps")
            dut.mon_temp_code.value = self.CODES[index % len(self.CODES)]
            self.toggle ^= 1
            dut.mon_temp_toggle.value = self.toggle
            index += 1

    async def scenario(self):
        await self.configure(BASE_CONFIG)
        run, sessions = self.run_config(div_sel=1, patterns=3)
        self.with_goldens(run, sessions)
        stop = {"done": False}
        cocotb.start_soon(self.sensor(stop))
        await self.program(run, sessions)
        start_edge = await self.start()
        idle_edge = await self.wait_idle(4 * self.run_cycles(run, sessions))
        stop["done"] = True

        # Records from the model of the unthrottled run
        result = self.model.run(run, sessions, self.cut_model)
        periods = self.shift_periods(start_edge, idle_edge)
        allowed = {run.div + BASE_CONFIG.gap(level) for level in (0, 1, 2)}
        lengths = sorted({length for load in periods for length in load})
        length = self.params["MAX_CHAIN_LEN"]
        self.expect([len(load) for load in periods] == [length] * sessions[0].patterns + [length - 1],
                    f"{[len(load) for load in periods]} shift periods per load")
        self.expect(set(lengths) <= allowed and len(lengths) > 1,
                    f"period lengths {lengths}, expected some of {sorted(allowed)} beyond {run.div}")

        # Allow the filler load's last period, which ends at no observed edge, any gap
        seen = sum(length - run.div for load in periods for length in load)
        added = await self.regs.read(regs.THR_ADDED)
        self.expect(added - seen in {BASE_CONFIG.gap(level) for level in (0, 1, 2)},
                    f"THR_ADDED {added}, {seen} cycles added before the filler load's last period")
        result.thr_added = added
        run_word = await self.regs.read(regs.THR_RUN)
        self.expect(run_word & 3 == 2 and run_word & regs.THR_THROTTLED,
                    f"THR_RUN {run_word:#x}, expected level 2 and throttled")
        result.thr_run = run_word
        plan = self.plan(run, sessions, result, start_edge)
        report = type("Report", (), {"errors": []})()
        await self.check_results(plan, report, "sensor clock")
        await self.read_counters()
        self.progress(f"sensor clock: period lengths {lengths}, {seen} cycles added before "
                      "the filler load's last period")

    def shift_periods(self, start_edge, idle_edge):
        """Lengths of the shift periods of every load: pulse to pulse with cut_se high, and
        the last pulse to the fall of cut_se that begins the window. The filler load ends
        at the stop, after the tail, so its last period is left out."""
        se_log = self.env.cut["cut_se"]
        pulses = self.env.cut.pulses(0, start_edge, idle_edge)
        shifts = [edge for edge in pulses if se_log.before_edge(edge) & 1]
        falls = [t // edge_time(1) for t, old, new in
                 se_log.changes(edge_time(start_edge), edge_time(idle_edge))
                 if old & 1 and not new & 1]
        loads = []
        for w0 in falls:
            load = [edge for edge in shifts if edge < w0 and (not loads or edge > loads[-1][-1])]
            if load:
                loads.append(load + [w0])
        if loads:
            loads[-1] = loads[-1][:-1]
        return [[b - a for a, b in zip(load, load[1:])] for load in loads]


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleTopUpTest(ThrottleTest, top_tests.TopUpTest):
    """A top-up run at level 3, which throttling must leave at full rate, and a BIST run at
    level 3 with throttling off."""

    async def scenario(self):
        await self.configure(BASE_CONFIG)
        await self.settle(CODE_OF_LEVEL[3])
        run, _ = self.run_config(div_sel=0, patterns=2)
        await self.run_topup(run, [self.topup_case(2)], "top-up at level 3")
        await self.read_counters()

        # Level 3 with the enable clear
        await self.configure(ThrottleConfig(**{**BASE_CONFIG.__dict__, "enable": 0}))
        await self.check_status("level 3, throttling off")
        run, sessions = self.run_config(div_sel=0, patterns=2)
        await self.with_goldens_and_run(run, sessions, "level 3, throttling off")

    async def with_goldens_and_run(self, run, sessions, label):
        self.with_goldens(run, sessions)
        await self.run_and_check(run, sessions, label)
        await self.read_counters()


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleResetTest(ThrottleTest):
    """The first APB access after rst_n with throttling enabled before it, START before the
    first conversion after rst_n, a toggle high or falling at the release of rst_n with the
    code bus changing after it, and toggle changes at the unit's first two edges."""

    async def reset_block(self, toggle=None, code=None):
        """Pulse rst_n, with the sensor ports set while it is low, and restart the model."""
        dut = cocotb.top
        await wait_cycles(1)
        dut.rst_n.value = 0
        self.mirror.reset()
        if toggle is not None:
            dut.mon_temp_code.value = code
            dut.mon_temp_toggle.value = toggle
            self.toggle = toggle
        await wait_cycles(4)
        dut.rst_n.value = 1
        release = current_cycle()
        self.mirror.reset()
        self.unit = throttle.ThrottleUnit(self.width, first_edge=release + RESET_RELEASE_EDGES,
                                          toggle_at_reset=self.toggle,
                                          code_at_reset=read_value(dut.mon_temp_code))
        self.words = {}
        return release

    async def first_status(self, release, label):
        """Read THR_STATUS in the first cycle that the block accepts. The unit's first edge
        is known to one edge only, so the value may be any that the model gives during the
        access."""
        transfer = await self.regs.access(False, regs.THR_STATUS, at_edge=release + 2)
        trace = self.unit.trace(transfer.complete_edge + 1)
        values = {trace.status(edge) for edge in range(release + 2, transfer.complete_edge + 1)}
        self.expect(not transfer.pslverr and transfer.prdata in values,
                    f"{label}: THR_STATUS {transfer.prdata:#010x}, modelled "
                    f"{sorted(hex(v) for v in values)}")
        self.progress(f"{label}: THR_STATUS {transfer.prdata:#010x} at edge {release + 2}")

    async def check_start(self, run, sessions, label, code):
        """Read THR_STATUS, then START a run without a timeout, which is refused with code 29
        or 30 while the taken code is critical or none is valid, and otherwise with 31."""
        await self.check_status(label)
        await self.refused(run, sessions, f"{label}, START", code, timeout=0)

    async def scenario(self):
        await self.configure(BASE_CONFIG)
        await self.settle(CODE_OF_LEVEL[1])
        await self.check_status("level 1 before rst_n")
        run, sessions = self.run_config()

        # First access a read of THR_STATUS, with the toggle left high through rst_n and a
        # critical code on the bus from the unit's second edge, which is never taken
        release = await self.reset_block()
        self.change_code(release + RESET_RELEASE_EDGES + 1, CODE_CRITICAL)
        await self.first_status(release, "first read after rst_n")
        await self.configure(BASE_CONFIG)
        await wait_cycles(FIRST_CONVERSION_GAP)
        await self.check_start(run, sessions, "toggle left high, critical code after release",
                               config_check.THR_STALE)

        # The next conversion is the toggle's fall
        await self.settle(CODE_OF_LEVEL[1])
        await self.check_start(run, sessions, "toggle falls after release",
                               config_check.THR_TIMEOUT)

        # First access the write that enables throttling, then START before any conversion,
        # with the toggle falling while rst_n is low, which is no change
        await self.settle(CODE_OF_LEVEL[2])
        release = await self.reset_block(toggle=0, code=CODE_OF_LEVEL[1])
        ctrl = BASE_CONFIG.words(self.params)[regs.THR_CTRL]
        transfer = await self.regs.write(regs.THR_CTRL, ctrl, at_edge=release + 2)
        self.expect(not transfer.pslverr, "the write of THR_CTRL in the first cycle was refused")
        self.words[regs.THR_CTRL] = ctrl
        self.unit.configure(transfer.complete_edge - 1, ThrottleConfig.from_words(self.words))
        await self.regs.read(regs.THR_CTRL)
        await self.configure(BASE_CONFIG)
        await self.check_status("enabled in the first write after rst_n")
        await self.refused(run, sessions, "START before the first conversion",
                           config_check.THR_STALE)

        # Toggle left high with a critical code, and a level 0 code on the bus from the
        # unit's third edge, where a toggle counted as a change would take it
        await self.settle(CODE_CRITICAL)
        release = await self.reset_block()
        self.change_code(release + RESET_RELEASE_EDGES + 2, CODE_OF_LEVEL[0])
        await wait_cycles(release + 2 - current_cycle())
        await self.configure(BASE_CONFIG)
        await wait_cycles(FIRST_CONVERSION_GAP)
        await self.check_start(run, sessions, "toggle left high, level 0 code after release",
                               config_check.THR_STALE)
        await self.settle(CODE_OF_LEVEL[2])
        await self.check_start(run, sessions, "toggle falls after the level 0 code",
                               config_check.THR_TIMEOUT)

        # Toggle changes first taken at the unit's first edge and at its second
        for offset, label, code in ((0, "toggle change at the first edge", config_check.THR_STALE),
                                    (1, "toggle change at the second edge",
                                     config_check.THR_TIMEOUT)):
            release = await self.reset_block()
            self.convert(release + RESET_RELEASE_EDGES + offset, CODE_OF_LEVEL[1])
            await wait_cycles(release + 2 - current_cycle())
            await self.configure(BASE_CONFIG)
            await wait_cycles(FIRST_CONVERSION_GAP)
            await self.check_start(run, sessions, label, code)

    async def refused(self, run, sessions, label, code, **fields):
        if fields:
            run = Globals(**{**run.__dict__, **fields})
        await ThrottleCheckTest.refused(self, run, sessions, label, code)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleTapTest(ThrottleTest, JtagTest):
    """A run started through the TAP, held at level 3 and ended by a TAP reset, and the
    first bridge access after each TAP reset with throttling enabled."""

    async def jtag_scenario(self):
        await self.configure(BASE_CONFIG)
        run, sessions = self.run_config(div_sel=0, patterns=2,
                                        irq_en=regs.STICKY_DONE | regs.STICKY_ABORTED)
        await self.settle(CODE_OF_LEVEL[0])
        self.spacing = await self.spacing_of(run, sessions, "TAP run")

        # First bridge access after each TAP reset, a read of THR_STATUS, then a write
        await self.settle(CODE_OF_LEVEL[2])
        for kind in ("trst_n", "tms"):
            await self.tap_reset(kind)
            await self.bridge_status(f"first bridge access after {kind}")
            await self.bridge_write(regs.THR_CTRL, self.words[regs.THR_CTRL])
            await self.check_status(f"after {kind}")

        # Hold load 0 at level 3 and reset the TAP in the held period
        await self.settle(CODE_OF_LEVEL[3])
        self.mirror.IDLE_STATUS_MASK = RegisterMirror.IDLE_STATUS_MASK & ~regs.STATUS_FROM_TAP
        self.tap_start = True
        try:
            schedule, result = await self.throttled_run(
                run, sessions, self.spacing, "TAP reset in a held period",
                stimulus=self.trst_in_hold, source="tap",
                pending=lambda start: [self.trst_edge + d for d in (3, 4, 5)])
        finally:
            del self.mirror.IDLE_STATUS_MASK
            self.tap_start = False
        self.expect(schedule.cut_edge is not None, "the TAP reset missed the held period")
        self.expect(result.abort_source == regs.ABORT_TAP_RESET, "abort source is not the TAP reset")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        await self.settle(CODE_OF_LEVEL[0])

    tap_start = False

    async def start(self):
        """START through the bridge while tap_start is set. The edge that took it is found from the first shift
        pulse, which follows it by the lead that the APB-started run measured."""
        if not self.tap_start:
            return await super().start()
        edge = await self.bridge_start()
        on_edge = await self.wait_test_mode(edge - 8)
        anchor = await self.next_pulse(on_edge)
        self.last_start = anchor - self.spacing.lead
        self.progress(f"bridge START, first shift pulse at {anchor}")
        return self.last_start

    async def trst_in_hold(self, start_edge):
        """Pull trst_n low 5.3 ns after an edge T inside the hold of load 0, which lasts
        until the abort, so T can follow the bridge START scans."""
        self.trst_edge = max(start_edge + self.spacing.lead + 60, current_cycle() + 20)
        await wait_until(edge_time(self.trst_edge) + 5300)
        await self.driver.assert_trst()
        await self.driver.idle(4)
        await self.driver.release_trst()
        await self.driver.run_ticks([(0, 0)])

    async def tap_reset(self, kind):
        if kind == "trst_n":
            await self.driver.assert_trst()
            await self.driver.idle(4)
            await self.driver.release_trst()
        else:
            await self.driver.reset_tms()
        await self.driver.run_ticks([(0, 0)])

    async def bridge_status(self, label):
        """Read THR_STATUS through SIB 9, where the model holds it still, and compare."""
        first = current_cycle()
        segment = await self.bridge_read(regs.THR_STATUS, label=label)
        last = current_cycle()
        trace = self.unit.trace(last + 1)
        values = {trace.status(edge) for edge in range(first, last + 1)}
        self.expect(segment.status == STATUS_DONE and values == {segment.data},
                    f"{label}: THR_STATUS {segment.data:#010x}, status {segment.status_name}, "
                    f"modelled {sorted(hex(v) for v in values)}")
        self.progress(f"{label}: THR_STATUS {segment.data:#010x} through the bridge")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ThrottleTwinTest(TwinTest):
    """A throttled run of one domain at level 2, and one held at level 3 and released,
    with every other domain compared with the mission twin in every cycle."""

    RELEASE_CYCLES = 400

    async def start_run(self, domains, scope_domain=None):
        """Program TIMEOUT after the run, since code 31 refuses a throttled run without it."""
        writes = self.regs.write_all

        async def with_timeout(pairs):
            await writes([(addr, 16 if addr == regs.TIMEOUT else data) for addr, data in pairs])
        self.regs.write_all = with_timeout
        try:
            return await super().start_run(domains, scope_domain)
        finally:
            del self.regs.write_all

    async def convert(self, code):
        """One conversion on a falling edge, then time for the level to follow it."""
        dut = cocotb.top
        await wait_cycles(1)
        dut.mon_temp_code.value = code
        self.toggle ^= 1
        dut.mon_temp_toggle.value = self.toggle
        await wait_cycles(FIRST_CONVERSION_GAP)

    async def scenario(self):
        twin = self.env.twin
        self.toggle = 0
        domain = 1
        others = self.all_domains & ~(1 << domain)
        length = domain_tables(self.params)["DOMAIN_CHAIN_LEN"][domain]
        await self.regs.write_all(list(regs.throttle_writes(BASE_CONFIG, self.params)))
        await self.expect_equal(self.all_domains, 200, "before the throttled runs")

        for label, code, release in (("level 2", CODE_OF_LEVEL[2], None),
                                     ("held at level 3", CODE_OF_LEVEL[3], CODE_OF_LEVEL[1])):
            await self.convert(code)
            twin.enable(self.all_domains)
            start_edge = await self.start_run(1 << domain, scope_domain=domain)
            if release is not None:
                await wait_cycles(self.RELEASE_CYCLES)
                await self.convert(release)
            idle_edge = await self.wait_idle()
            counts = twin.counts()
            twin.disable()
            self.progress(f"{label}: START at {start_edge}, idle at {idle_edge}, cycles "
                          f"differing from the twin {counts}")
            self.expect(not any(counts[d] for d in range(len(counts)) if (others >> d) & 1),
                        f"{label}: other domains differed from the twin {counts}")
            self.expect(counts[domain] > 0, f"{label}: the domain never differed from the twin")

            # Added cycles from the period rule, every load of the 2-pattern session
            run_word = await self.regs.read(regs.THR_RUN)
            added = await self.regs.read(regs.THR_ADDED)
            constant = 3 * length * BASE_CONFIG.gap(2)
            if release is None:
                self.expect(run_word == 2 | regs.THR_THROTTLED and added == constant,
                            f"{label}: THR_RUN {run_word:#x}, THR_ADDED {added}, expected "
                            f"{2 | regs.THR_THROTTLED:#x} and {constant}")
            else:
                self.expect(run_word == 3 | regs.THR_THROTTLED
                            and added > self.RELEASE_CYCLES // 2,
                            f"{label}: THR_RUN {run_word:#x}, THR_ADDED {added}, expected "
                            f"{3 | regs.THR_THROTTLED:#x} and more than the hold")
            self.progress(f"{label}: THR_RUN {run_word:#x}, THR_ADDED {added}")
            await self.convert(CODE_OF_LEVEL[0])
            await self.expect_equal(self.all_domains, 1000, f"after the run {label}")
