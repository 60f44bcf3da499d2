# Run timeline checks against the model

from dataclasses import dataclass, field
from typing import List, Optional

import numpy as np

from dv.model import regs, timeline
from dv.top.tb_env import CLOCK_PERIOD_PS, edge_time

TAIL_MIN = 4
ERROR_LIMIT = 12


def pack_bits(rows):
    """Integers from the rows of a [n, width] 0/1 array, column 0 as bit 0."""
    rows = np.asarray(rows, dtype=np.uint8)
    packed = np.packbits(rows, axis=-1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


def captured_se_changes(plan, domain, loads):
    """(edge, value) of cut_se[domain] around the capture of every captured load below loads,
    relative to P(0) of the plan's first load."""
    changes = []
    if domain not in plan.timeline.domains:
        return changes
    for load in range(loads):
        if plan.captured(load):
            origin = load * plan.timeline.period
            changes.append((origin + plan.timeline.se_fall(domain), 0))
            changes.append((origin + plan.timeline.se_rise(domain), 1))
    return changes


@dataclass
class SessionPlan:
    index: int
    session: regs.Session
    timeline: timeline.LoadTimeline
    last_load: Optional[int] = None
    last_window: bool = False

    @property
    def patterns(self):
        return self.session.patterns

    @property
    def loads(self):
        return self.patterns + 1 if self.last_load is None else self.last_load + 1

    def captured(self, load):
        if load >= self.patterns:
            return False
        return self.last_load is None or load < self.last_load \
            or (load == self.last_load and self.last_window)

    def clock_edges(self, domain):
        return timeline.session_clock_edges(self.timeline, self.patterns, domain,
                                            self.last_load, self.last_window)

    def se_changes(self, domain):
        """(edge, value) of cut_se[domain] relative to P(0) of load 0."""
        return captured_se_changes(self, domain, self.patterns)


@dataclass
class RunPlan:
    run: regs.Globals
    sessions: List[SessionPlan]
    result: object
    start_edge: int
    entered: bool = True
    aborted: bool = False
    released: bool = True
    irq_done_only: bool = False


@dataclass
class RunReport:
    errors: List[str] = field(default_factory=list)
    anchors: List[Optional[int]] = field(default_factory=list)
    on_edge: Optional[int] = None
    stop_edge: Optional[int] = None
    release_edge: Optional[int] = None
    periods: dict = field(default_factory=dict)
    capture_gaps: dict = field(default_factory=dict)
    slices_checked: int = 0
    unload_bits_checked: int = 0
    strobes_checked: int = 0

    def error(self, message):
        self.errors.append(message)


def locate(edge, anchor, load_timeline, patterns):
    """Region of a session that contains an edge, with its distance to the nearest boundary.

    Returns (region, load, margin) with region "lead-in", "shift", "window" or "tail".
    """
    relative = edge - anchor
    if relative < 0:
        return "lead-in", -1, -relative
    period = load_timeline.period
    shift_length = load_timeline.length * load_timeline.div
    load, offset = divmod(relative, period)
    if load > patterns or (load == patterns and offset >= shift_length):
        return "tail", patterns, relative - patterns * period - shift_length
    if offset < shift_length:
        return "shift", load, min(offset, shift_length - offset)
    return "window", load, min(offset - shift_length, period - offset)


class RunChecker:
    """Compares the logged CUT side of one run with the model's timeline and data."""

    def __init__(self, cut_monitor, params):
        self.cut = cut_monitor
        self.params = params
        self.num_domains = params["NUM_DOMAINS"]
        self.length = params["MAX_CHAIN_LEN"]

    def pulses(self, first_edge, last_edge):
        return {d: self.cut.pulses(d, first_edge, last_edge) for d in range(self.num_domains)}

    def mode_edges(self, plan, report, end_edge):
        """Edges where test mode rose and fell and where the run's check ends, or None where
        the run does not enter test mode."""
        logs = self.cut.logs
        start_ps = edge_time(plan.start_edge)
        mode_changes = logs["cut_test_mode"].changes(start_ps, edge_time(end_edge))
        rises = [time_ps for time_ps, _, new in mode_changes if new]
        falls = [time_ps for time_ps, _, new in mode_changes if not new]

        # Expect no CUT-side change without test entry
        if not plan.entered:
            if rises:
                report.error(f"cut_test_mode rose at {rises[0]} ps although the run must not enter")
            for name in ("cut_se", "cut_si", "cut_tp_ctrl_en", "cut_tp_obs_en", "rst_req",
                         "chan_strobe"):
                changes = logs[name].changes(start_ps, edge_time(end_edge))
                if changes:
                    report.error(f"{name} changed at {changes[0][0]} ps in a run that never "
                                 "enters test mode")
            return None
        if not rises:
            report.error("cut_test_mode never rose")
            return None
        on_edge = rises[0] // CLOCK_PERIOD_PS
        off_edge = falls[0] // CLOCK_PERIOD_PS if falls else None
        last_edge = off_edge if off_edge is not None else end_edge
        report.on_edge = on_edge
        report.release_edge = off_edge
        self.check_entry(plan, report, on_edge)
        return on_edge, off_edge, last_edge

    def anchor_sessions(self, plan, report, observed, on_edge):
        """Anchor every session at its first shift pulse, compare the pulses of every domain
        and return the edge of the last expected pulse."""
        expected = {d: [] for d in range(self.num_domains)}
        cursor = on_edge + 1
        for session_plan in plan.sessions:
            relative = {d: session_plan.clock_edges(d) for d in range(self.num_domains)}
            ends = [edges[-1] for edges in relative.values() if edges]
            if not ends:
                report.anchors.append(None)
                continue
            later = [edge for edges in observed.values() for edge in edges if edge > cursor]
            if not later:
                report.error(f"session {session_plan.index} never pulsed")
                report.anchors.append(None)
                break
            anchor = min(later)
            report.anchors.append(anchor)
            gap = TAIL_MIN + session_plan.timeline.window if session_plan.index else \
                session_plan.timeline.window
            if anchor - cursor < gap:
                report.error(f"session {session_plan.index} starts {anchor - cursor} cycles after "
                             f"the previous activity, expected at least {gap}")

            # Bound the start of a re-run session by its fast-forward and lead-in
            limit = getattr(session_plan, "lead_in_limit", None)
            if limit is not None and anchor - cursor > limit:
                report.error(f"re-run session {session_plan.index} starts {anchor - cursor} "
                             f"cycles after the previous activity, more than the fast-forward "
                             f"and lead-in allow ({limit})")
            for d in range(self.num_domains):
                expected[d] += [anchor + edge for edge in relative[d]]
            cursor = anchor + max(ends)
        for d in range(self.num_domains):
            self.compare_edges(report, f"cut_clk[{d}] pulses", observed[d], expected[d])
        return cursor

    def check_controls(self, plan, report, edges):
        """Compare the CUT clock pulses, scan enable, exit order and test point enables, and
        return the observed pulses of every domain."""
        on_edge, off_edge, last_edge = edges

        # Compare pulses per session, anchored at the first shift pulse of each
        observed = self.pulses(on_edge, last_edge)
        last_pulse = self.anchor_sessions(plan, report, observed, on_edge)

        # Check scan enable, exit order and test point enables
        stop_edge = self.check_scan_enable(plan, report, on_edge, last_edge, last_pulse)
        report.stop_edge = stop_edge
        self.check_exit(plan, report, stop_edge, off_edge, last_edge)
        self.check_test_points(plan, report, on_edge, off_edge, last_edge)
        return observed

    def check(self, plan, end_edge):
        report = RunReport()
        edges = self.mode_edges(plan, report, end_edge)
        if edges is None:
            return report
        on_edge, _, last_edge = edges
        observed = self.check_controls(plan, report, edges)

        # Compare scan data
        pulse_edges = {edge for edges in observed.values() for edge in edges}
        self.check_scan_data(plan, report, pulse_edges, on_edge, last_edge)
        if any(session_plan.timeline.topup for session_plan in plan.sessions):
            self.check_strobes(plan, report, on_edge, last_edge)
        else:
            strobes = self.cut.logs["chan_strobe"].changes(edge_time(on_edge),
                                                           edge_time(last_edge))
            if strobes:
                report.error(f"chan_strobe changed at {strobes[0][0]} ps in a BIST run")
        self.measure(plan, report, observed)
        return report

    def compare_edges(self, report, name, observed, expected):
        if observed == expected:
            return
        extra = sorted(set(observed) - set(expected))
        missing = sorted(set(expected) - set(observed))
        report.error(f"{name}: {len(observed)} observed, {len(expected)} expected; first "
                     f"unexpected {extra[:4]}, first missing {missing[:4]}")

    def check_entry(self, plan, report, on_edge):
        limit = 8 + 8 * plan.run.sessions + 2
        if on_edge - plan.start_edge > limit:
            report.error(f"test mode rose {on_edge - plan.start_edge} cycles after START, "
                         f"more than the check and entry allow ({limit})")
        clocks = self.pulses(on_edge - 1, on_edge)
        for d in range(self.num_domains):
            if clocks[d] != [on_edge - 1]:
                report.error(f"entry: cut_clk[{d}] pulsed at {clocks[d]} around test mode rising "
                             f"at {on_edge}, expected the last mission pulse at {on_edge - 1} only")

    def check_scan_enable(self, plan, report, on_edge, last_edge, last_pulse):
        log = self.cut.logs["cut_se"]
        all_ones = (1 << self.num_domains) - 1
        if log.before_edge(on_edge) != 0:
            report.error(f"cut_se was {log.before_edge(on_edge):#x} before test entry")
        changes = log.changes(edge_time(on_edge), edge_time(last_edge))
        stop_edge = None
        for time_ps, old, new in changes:
            if time_ps % CLOCK_PERIOD_PS:
                report.error(f"cut_se changed at {time_ps} ps, off a clk rising edge")
        if changes and changes[-1][2] == 0 and changes[-1][1] == all_ones:
            stop_edge = changes[-1][0] // CLOCK_PERIOD_PS
        elif changes:
            report.error(f"cut_se did not end with every domain falling together "
                         f"(last change {changes[-1][1]:#x} to {changes[-1][2]:#x})")
        else:
            report.error("cut_se never changed during the run")
            return None
        if stop_edge is not None:
            tail = stop_edge - last_pulse
            if tail < (1 if plan.aborted else TAIL_MIN):
                report.error(f"stop {tail} cycles after the last pulse")

        # Compare every domain's changes before the stop
        for d in range(self.num_domains):
            observed = [(time_ps // CLOCK_PERIOD_PS, (new >> d) & 1)
                        for time_ps, old, new in changes if ((old ^ new) >> d) & 1]
            expected = [(on_edge + 1, 1)]
            for session_plan, anchor in zip(plan.sessions, report.anchors):
                if anchor is not None:
                    expected += [(anchor + edge, value) for edge, value in session_plan.se_changes(d)]
            if stop_edge is not None:
                expected.append((stop_edge, 0))
            if observed != expected:
                index = next((i for i, (a, b) in enumerate(zip(observed, expected)) if a != b),
                             min(len(observed), len(expected)))
                report.error(f"cut_se[{d}]: change {index} is "
                             f"{observed[index] if index < len(observed) else 'missing'}, "
                             f"expected {expected[index] if index < len(expected) else 'none'} "
                             f"({len(observed)} observed, {len(expected)} expected)")
        return stop_edge

    def check_exit(self, plan, report, stop_edge, off_edge, last_edge):
        logs = self.cut.logs
        if stop_edge is None:
            return
        request = logs["rst_req"].changes(edge_time(stop_edge) - CLOCK_PERIOD_PS,
                                          edge_time(last_edge + 2))
        rises = [t // CLOCK_PERIOD_PS for t, _, new in request if new]
        falls = [t // CLOCK_PERIOD_PS for t, _, new in request if not new]
        if rises[:1] != [stop_edge + 1]:
            report.error(f"rst_req rose at {rises[:1]}, expected at the edge after the stop "
                         f"({stop_edge + 1})")
        if not plan.released:
            if off_edge is not None:
                report.error(f"cut_test_mode fell at edge {off_edge} although rst_ack never rose")
            return
        if off_edge is None:
            report.error("cut_test_mode never fell")
            return
        acks = [t for t, _, new in logs["rst_ack"].changes(edge_time(stop_edge)) if new]
        if not acks:
            report.error("rst_ack never rose, yet test mode was left")
            return
        expected_release = acks[0] // CLOCK_PERIOD_PS + 3
        if off_edge != expected_release:
            report.error(f"release at edge {off_edge}, expected {expected_release}, the second "
                         f"edge after rst_ack rose at {acks[0]} ps")
        if falls[:1] != [off_edge + 1]:
            report.error(f"rst_req fell at {falls[:1]}, expected {off_edge + 1}")
        clocks = self.pulses(off_edge, off_edge + 2)
        for d in range(self.num_domains):
            if clocks[d] != [off_edge + 1, off_edge + 2]:
                report.error(f"exit: cut_clk[{d}] pulsed at {clocks[d]} after the release at "
                             f"{off_edge}, expected mission pulses from {off_edge + 1}")

        # Check the done bit against the end of the handshake
        if plan.irq_done_only:
            drops = [t for t, _, new in logs["rst_ack"].changes(edge_time(off_edge)) if not new]
            irq = [t // CLOCK_PERIOD_PS for t, _, new in
                   logs["irq"].changes(edge_time(plan.start_edge)) if new]
            if drops:
                expected_irq = drops[0] // CLOCK_PERIOD_PS + 5
                if irq[:1] != [expected_irq]:
                    report.error(f"irq for done rose at {irq[:1]}, expected {expected_irq} "
                                 f"(idle two edges after rst_ack fell at {drops[0]} ps, sticky one later, irq one after that)")

    def check_test_points(self, plan, report, on_edge, off_edge, last_edge):
        for name, key, count in (("cut_tp_ctrl_en", "tp_ctrl", "NUM_TP_CTRL"),
                                 ("cut_tp_obs_en", "tp_obs", "NUM_TP_OBS")):
            log = self.cut.logs[name]
            width_mask = (1 << self.params[count]) - 1
            steps = []
            cursor = on_edge
            for session_plan, anchor in zip(plan.sessions, report.anchors):
                value = getattr(session_plan.session, key) & width_mask
                if session_plan.index == 0:
                    steps.append((value, on_edge, on_edge))
                else:
                    latest = anchor - session_plan.timeline.window if anchor is not None \
                        else last_edge
                    steps.append((value, cursor + 1, latest))
                if anchor is not None:
                    cursor = anchor + max(max(edges) for edges in
                                          (session_plan.clock_edges(d)
                                           for d in range(self.num_domains)) if edges)
            if off_edge is not None:
                steps.append((0, off_edge, off_edge))
            changes = [(t // CLOCK_PERIOD_PS, new) for t, _, new in
                       log.changes(edge_time(on_edge), edge_time(last_edge))]
            previous = log.before_edge(on_edge)
            if previous:
                report.error(f"{name} was {previous:#x} before test entry")
            expected_steps = []
            for value, earliest, latest in steps:
                if value != previous:
                    expected_steps.append((value, earliest, latest))
                    previous = value
            if len(changes) != len(expected_steps):
                report.error(f"{name}: {len(changes)} changes observed, {len(expected_steps)} "
                             f"expected ({changes[:4]} against {expected_steps[:4]})")
                continue
            for (edge, value), (want, earliest, latest) in zip(changes, expected_steps):
                if value != want or not earliest <= edge <= latest:
                    report.error(f"{name} became {value:#x} at edge {edge}, expected {want:#x} "
                                 f"between edges {earliest} and {latest}")

    def check_scan_data(self, plan, report, pulse_edges, on_edge, last_edge):
        si_log = self.cut.logs["cut_si"]
        so_log = self.cut.logs["cut_so"]
        mismatches = 0

        # Keep cut_si changes off every pulse edge
        for time_ps, _, _ in si_log.changes(edge_time(on_edge), edge_time(last_edge)):
            if time_ps % CLOCK_PERIOD_PS == 0 and time_ps // CLOCK_PERIOD_PS in pulse_edges:
                report.error(f"cut_si changed on the pulse edge {time_ps // CLOCK_PERIOD_PS}")
                break

        for session_plan, anchor in zip(plan.sessions, report.anchors):
            if anchor is None:
                continue
            trace = plan.result.sessions[session_plan.index].trace
            load_timeline = session_plan.timeline
            period, div, half = load_timeline.period, load_timeline.div, load_timeline.half
            for load in range(session_plan.loads):
                origin = anchor + load * period
                expected = pack_bits(trace.load_slices[load])
                for t in range(self.length):
                    observed = si_log.before_edge(origin + t * div)
                    report.slices_checked += 1
                    if observed != expected[t]:
                        mismatches += 1
                        if mismatches <= ERROR_LIMIT:
                            report.error(f"cut_si session {session_plan.index} load {load} slice "
                                         f"{t}: {observed:#x}, expected {expected[t]:#x}")
                if load == 0:
                    continue
                unload = trace.unload_slices[load]
                values = pack_bits(unload == 1)
                known = pack_bits(unload != 2)
                for t in range(self.length):
                    observed = so_log.before_edge(origin + t * div - half)
                    report.unload_bits_checked += bin(known[t]).count("1")
                    if (observed ^ values[t]) & known[t]:
                        mismatches += 1
                        if mismatches <= ERROR_LIMIT:
                            report.error(f"cut_so session {session_plan.index} load {load} "
                                         f"unload slice {t}: {observed:#x}, expected "
                                         f"{values[t]:#x} under {known[t]:#x}")
        if mismatches > ERROR_LIMIT:
            report.error(f"{mismatches} scan data mismatches in all")

    def check_strobes(self, plan, report, on_edge, last_edge):
        """chan_strobe high in the cycle before every edge that takes a channel word, low elsewhere."""
        log = self.cut.logs["chan_strobe"]
        if log.before_edge(on_edge):
            report.error("chan_strobe was high before test entry")

        # Collect the cycles in which the strobe was high
        observed = set()
        rise = None
        for time_ps, _, new in log.changes(edge_time(on_edge), edge_time(last_edge)):
            if time_ps % CLOCK_PERIOD_PS:
                report.error(f"chan_strobe changed at {time_ps} ps, off a clk rising edge")
                continue
            edge = time_ps // CLOCK_PERIOD_PS
            if new:
                rise = edge
            elif rise is not None:
                observed.update(range(rise, edge))
                rise = None
        if rise is not None:
            observed.update(range(rise, last_edge))

        # Expect INIT_eff cycles before each load and one per shift period during it
        expected = set()
        for session_plan, anchor in zip(plan.sessions, report.anchors):
            load_timeline = session_plan.timeline
            if anchor is None or not load_timeline.topup:
                continue
            for load in range(session_plan.loads):
                origin = anchor + load * load_timeline.period
                expected.update(origin + edge for edge in load_timeline.strobe_cycles())

        # Leave out the window after the last load of an aborted run
        # Its INIT words are requested before the abort decision, so they may or may not come.
        if plan.aborted and plan.sessions:
            last = plan.sessions[-1]
            anchor = report.anchors[-1] if len(report.anchors) == len(plan.sessions) else None
            if anchor is None:
                cutoff = max(expected, default=on_edge) + 1
            else:
                cutoff = anchor + (last.loads - 1) * last.timeline.period + last.timeline.w0
            observed = {edge for edge in observed if edge < cutoff}
            expected = {edge for edge in expected if edge < cutoff}
        report.strobes_checked = len(expected)
        self.compare_edges(report, "chan_strobe cycles", sorted(observed), sorted(expected))

    def measure(self, plan, report, observed):
        """Pattern periods and launch-to-capture gaps taken from the observed pulses."""
        se_log = self.cut.logs["cut_se"]
        all_ones = (1 << self.num_domains) - 1
        pulse_sets = [set(pulses) for pulses in observed.values()]
        shift_edges = [edge for edge in sorted(set.union(*pulse_sets))
                       if all(edge in pulses for pulses in pulse_sets)
                       and se_log.before_edge(edge) == all_ones]
        for session_plan, anchor in zip(plan.sessions, report.anchors):
            if anchor is None:
                continue
            ends = [edges[-1] for edges in (session_plan.clock_edges(d)
                                            for d in range(self.num_domains)) if edges]
            shifts = [edge for edge in shift_edges if anchor <= edge <= anchor + max(ends)]
            starts = shifts[::self.length]
            report.periods[session_plan.index] = sorted({b - a for a, b in zip(starts, starts[1:])})

        # Measure gaps between capture pulses of one window
        for d in range(self.num_domains):
            captures = [edge for edge in observed[d] if not (se_log.before_edge(edge) >> d) & 1]
            gaps = set()
            for first, second in zip(captures, captures[1:]):
                rises = se_log.bit_edges(d, True, edge_time(first), edge_time(second))
                if not rises:
                    gaps.add(second - first)
            report.capture_gaps[d] = sorted(gaps)
