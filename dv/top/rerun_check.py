# Re-run timeline and raw unload checks

from dataclasses import dataclass, field
from typing import Optional

import numpy as np

from dv.model import config_check, regs, timeline
from dv.top.run_check import ERROR_LIMIT, RunChecker, RunReport, captured_se_changes, pack_bits
from dv.top.tb_env import CLOCK_PERIOD_PS, edge_time

X = 2


@dataclass
class RerunPlan:
    """One re-run session of a run. session is its target, whose pulses and test points
    the re-run applies."""

    index: int
    session: regs.Session
    rerun: regs.Session
    timeline: timeline.RerunTimeline
    count: int
    last_load: Optional[int] = None
    captured_last: bool = True
    lead_in_limit: Optional[int] = None

    @property
    def loads(self):
        return self.count if self.last_load is None else self.last_load + 1

    def captured(self, load):
        return load < self.loads - 1 or self.last_load is None or self.captured_last

    def clock_edges(self, domain):
        return timeline.rerun_clock_edges(self.timeline, self.count, domain, self.last_load,
                                          self.captured_last)

    def se_changes(self, domain):
        """(edge, value) of cut_se[domain] relative to P(0) of the first load."""
        return captured_se_changes(self, domain, self.loads)


@dataclass
class RerunReport(RunReport):
    raw_streams: dict = field(default_factory=dict)
    raw_bits_checked: int = 0
    si_slices: dict = field(default_factory=dict)


class RerunChecker(RunChecker):
    """Checks runs that hold re-run sessions: pulses, scan enable, exit and test points as
    for any run, then cut_si, chan_strobe and chan_out of every re-run pattern."""

    def __init__(self, cut_monitor, params, chan_out_log):
        super().__init__(cut_monitor, params)
        self.chan_out = chan_out_log
        self.num_channels = params["NUM_CHANNELS"]

    def check(self, plan, end_edge):
        report = RerunReport()
        edges = self.mode_edges(plan, report, end_edge)
        if edges is None:
            if not plan.entered:
                self.check_chan_out_low(report, plan.start_edge, end_edge, [])
            return report
        on_edge, _, last_edge = edges
        observed = self.check_controls(plan, report, edges)

        # Compare BIST scan data with the run checker
        pulse_edges = {edge for edges in observed.values() for edge in edges}
        bist = [(p, a) for p, a in zip(plan.sessions, report.anchors) if not isinstance(p, RerunPlan)]
        if bist:
            sub_plan = type(plan)(**{**vars(plan), "sessions": [p for p, _ in bist]})
            sub_report = RunReport(anchors=[a for _, a in bist])
            self.check_scan_data(sub_plan, sub_report, pulse_edges, on_edge, last_edge)
            report.errors += sub_report.errors
            report.slices_checked += sub_report.slices_checked
            report.unload_bits_checked += sub_report.unload_bits_checked
            self.record_slices(report, bist)

        # Compare re-run loads, strobes and raw streams
        windows = []
        strobes = set()
        for session_plan, anchor in zip(plan.sessions, report.anchors):
            if isinstance(session_plan, RerunPlan) and anchor is not None:
                self.check_rerun(plan, session_plan, anchor, report, windows, strobes)
        self.check_strobe_cycles(report, on_edge, last_edge, strobes)
        self.check_chan_out_low(report, plan.start_edge, end_edge, windows)
        return report

    def check_entry(self, plan, report, on_edge):
        sessions = [getattr(p, "rerun", p.session) for p in plan.sessions]
        limit = config_check.check_cycles(plan.run, sessions) + 2
        if on_edge - plan.start_edge > limit:
            report.error(f"test mode rose {on_edge - plan.start_edge} cycles after START, "
                         f"more than the check and entry allow ({limit})")
        clocks = self.pulses(on_edge - 1, on_edge)
        for d in range(self.num_domains):
            if clocks[d] != [on_edge - 1]:
                report.error(f"entry: cut_clk[{d}] pulsed at {clocks[d]} around test mode "
                             f"rising at {on_edge}")

    def observed_slices(self, origin, load_timeline):
        si_log = self.cut.logs["cut_si"]
        return [si_log.before_edge(origin + t * load_timeline.div)
                for t in range(load_timeline.length)]

    def record_slices(self, report, pairs):
        """Keep the observed cut_si slices of every BIST load, for comparisons across runs."""
        for session_plan, anchor in pairs:
            if anchor is None:
                continue
            load_timeline = session_plan.timeline
            report.si_slices[session_plan.index] = [
                self.observed_slices(anchor + load * load_timeline.period, load_timeline)
                for load in range(session_plan.loads)]

    def check_rerun(self, plan, session_plan, anchor, report, windows, strobes):
        trace = plan.result.sessions[session_plan.index].trace
        line = session_plan.timeline
        length, channels = line.raw_length, self.num_channels
        observed_streams = np.zeros((session_plan.loads, channels, length), dtype=np.uint8)
        slices = []
        mismatches = 0
        for load in range(session_plan.loads):
            origin = anchor + load * line.period

            # Compare cut_si with the target's load
            observed = self.observed_slices(origin, line)
            slices.append(observed)
            expected = pack_bits(trace.load_slices[load]) if load < len(trace.load_slices) else None
            if expected is not None:
                for t, value in enumerate(observed):
                    report.slices_checked += 1
                    if value != expected[t]:
                        mismatches += 1
                        if mismatches <= ERROR_LIMIT:
                            report.error(f"cut_si re-run session {session_plan.index} pattern "
                                         f"{trace.first_pattern + load} slice {t}: {value:#x}, "
                                         f"expected {expected[t]:#x}")
            if not session_plan.captured(load):
                continue

            # Read chan_out at every raw edge and expect it to hold for a shift period
            edges = [origin + edge for edge in line.raw_edges()]
            windows.append((edges[0], edges[-1] + line.div))
            strobes.update(edges)
            for t, edge in enumerate(edges):
                value = self.chan_out.after_edge(edge)
                held = self.chan_out.before_edge(edge + line.div)
                if held != value:
                    mismatches += 1
                    if mismatches <= ERROR_LIMIT:
                        report.error(f"chan_out changed from {value:#x} to {held:#x} within raw "
                                     f"bit {t} of pattern {trace.first_pattern + load}")
                for group in range(channels):
                    observed_streams[load, group, t] = (value >> group) & 1

            # Compare every known bit with the model run on the same CUT
            if load < len(trace.raw_streams):
                want = trace.raw_streams[load]
                known = want != X
                report.raw_bits_checked += int(known.sum())
                wrong = np.argwhere(known & (observed_streams[load] != want))
                for group, bit in wrong[:ERROR_LIMIT]:
                    report.error(f"chan_out[{group}] raw bit {bit} of pattern "
                                 f"{trace.first_pattern + load}: {observed_streams[load, group, bit]}, "
                                 f"expected {want[group, bit]}")
                if len(wrong) > ERROR_LIMIT:
                    report.error(f"{len(wrong)} raw bits of pattern {trace.first_pattern + load} "
                                 "differ in all")
        if mismatches > ERROR_LIMIT:
            report.error(f"{mismatches} re-run scan data mismatches in all")
        report.raw_streams[session_plan.index] = observed_streams
        report.si_slices[session_plan.index] = slices

    def check_strobe_cycles(self, report, on_edge, last_edge, expected):
        log = self.cut.logs["chan_strobe"]
        observed = set()
        rise = None
        for time_ps, _, new in log.changes(edge_time(on_edge - 1), edge_time(last_edge)):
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
        report.strobes_checked = len(expected)
        self.compare_edges(report, "chan_strobe cycles", sorted(observed), sorted(expected))

    def check_chan_out_low(self, report, start_edge, end_edge, windows):
        """chan_out may change only at raw edges, and is low outside raw unloads."""
        allowed = sorted(windows)
        if self.chan_out.before_edge(start_edge):
            report.error("chan_out was not low before the run")
        count = 0
        for time_ps, _, new in self.chan_out.changes(edge_time(start_edge), edge_time(end_edge)):
            edge = time_ps // CLOCK_PERIOD_PS
            inside = any(first <= edge < end for first, end in allowed)
            if time_ps % CLOCK_PERIOD_PS or (new and not inside):
                count += 1
                if count <= 4:
                    report.error(f"chan_out became {new:#x} at {time_ps} ps, outside the raw "
                                 "unloads or off a clk edge")
        for first, end in allowed:
            if self.chan_out.after_edge(end):
                report.error(f"chan_out is {self.chan_out.after_edge(end):#x} after the raw "
                             f"unload ending at edge {end}")


def failing_cells(model, observed, expected):
    """Cells named by raw bits that differ from the expected response.

    observed and expected are [patterns, channels, U]; X in expected is not compared.
    Returns {(chain, cell): [patterns]} and the count of differing bits from other sources.
    """
    cells = {}
    others = 0
    known = expected != X
    for pattern, group, bit in np.argwhere(known & (observed != expected)):
        source = model.raw_source(int(group), int(bit))
        if source[0] == "cell":
            cells.setdefault((source[1], source[2]), []).append(int(pattern))
        else:
            others += 1
    return cells, others
