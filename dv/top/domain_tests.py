# Run of one domain tests

from dataclasses import dataclass, field, replace
from typing import List, Optional

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, ReadOnly

from dv.model import build_params, config_check, regs, stream, timeline
from dv.model.lbist_model import ABORT_SOURCES
from dv.model.regs import Globals, Session, StreamConfig
from dv.top.jtag_agent import STATUS_DONE, Request
from dv.top.jtag_tests import BOUND_EDGES, BOUND_TCK_PERIOD_PS, JtagTest
from dv.top.run_check import ERROR_LIMIT, TAIL_MIN, RunPlan, locate, pack_bits
from dv.top.tb_env import (
    CLOCK_PERIOD_PS,
    HALF_PERIOD_PS,
    HANDSHAKE_LIMIT,
    ApbAccessSeq,
    ApbItem,
    RegisterMirror,
    current_cycle,
    edge_time,
    now,
    read_value,
    wait_cycles,
    wait_until,
)
from dv.top.top_tests import SIM_TIMEOUT_MS, BdfTest

STATUS_SCOPE = regs.STATUS_SCOPE
STATUS_DOMAIN_LSB = regs.STATUS_DOMAIN_LSB
SCOPE_CODES = (25, 26, 27, 28)

# Pulse program of the reference CUT, three pulses in every domain
REFERENCE_PROGRAM = dict(pulse_count=[3] * 8, pulse_start=[0] * 8)
REFERENCE_DOMAINS = 0b0111

def port_edge(time_ps):
    """First rising edge that samples a level changed at time_ps, a falling edge."""
    return time_ps // CLOCK_PERIOD_PS + 1


def bit(value, index):
    return (value >> index) & 1


def rises_of(log, index, start_edge, end_edge=None):
    end = None if end_edge is None else edge_time(end_edge)
    return [t // CLOCK_PERIOD_PS for t in log.bit_edges(index, True, edge_time(start_edge), end)]


def falls_of(log, index, start_edge, end_edge=None):
    end = None if end_edge is None else edge_time(end_edge)
    return [t // CLOCK_PERIOD_PS for t in log.bit_edges(index, False, edge_time(start_edge), end)]


@dataclass
class DomainPlan:
    """What a run of one domain is expected to do, with the edges the test already knows."""

    domain: int
    plan: RunPlan
    retry_edges: List[int] = field(default_factory=list)
    reset_edge: Optional[int] = None
    isolate_edge: Optional[int] = None
    first_shift_edge: Optional[int] = None


@dataclass
class DomainReport:
    errors: List[str] = field(default_factory=list)
    isolate_edge: Optional[int] = None
    stop_edge: Optional[int] = None
    release_edge: Optional[int] = None
    idle_edge: Optional[int] = None
    anchors: List[Optional[int]] = field(default_factory=list)
    periods: dict = field(default_factory=dict)
    slices_checked: int = 0
    unload_bits_checked: int = 0

    def error(self, message):
        self.errors.append(message)


class DomainChecker:
    """Compares the logged ports of one run of domain D with the specification's entry and
    exit tables and with the model's timeline and scan data."""

    def __init__(self, logs, params, tables):
        self.logs = logs
        self.params = params
        self.tables = tables
        self.num_domains = params["NUM_DOMAINS"]
        self.all_ones = (1 << self.num_domains) - 1

    def pulses(self, domain, first_edge, last_edge):
        return rises_of(self.logs["cut_clk"], domain, first_edge, last_edge)

    def check(self, dplan, end_edge):
        """Check up to end_edge, whose own changes may not be logged yet."""
        report = DomainReport()
        end_edge -= 1
        plan, domain = dplan.plan, dplan.domain
        if not plan.entered:
            self.check_untouched(report, plan.start_edge, end_edge, "refused run")
            self.check_refused_scope(dplan, report, end_edge)
            return report

        # Find the isolate step and check the entry
        iso_rises = rises_of(self.logs["cut_iso"], domain, plan.start_edge, end_edge)
        if not iso_rises:
            report.error(f"cut_iso[{domain}] never rose")
            return report
        isolate = report.isolate_edge = iso_rises[0]
        self.check_entry(plan, domain, report, isolate, exact=dplan.isolate_edge)

        # Find the release and the idle edge
        test_falls = falls_of(self.logs["cut_domain_test"], domain, isolate, end_edge)
        report.release_edge = test_falls[0] if test_falls else None
        restored = [t // CLOCK_PERIOD_PS for t, _, new in
                    self.logs["rst_domains"].changes(edge_time(isolate), edge_time(end_edge))
                    if new == self.all_ones]
        report.idle_edge = restored[0] if restored else None

        # With one domain rst_domains never changes, so take idle from the fall of rst_ack
        if 1 << domain == self.all_ones and report.release_edge is not None:
            drops = [t for t, _, new in self.logs["rst_ack"].changes(
                edge_time(report.release_edge), edge_time(end_edge)) if not new]
            report.idle_edge = timeline.synchronized_edge(port_edge(drops[0])) if drops else None
        if dplan.reset_edge is not None:
            last_edge = dplan.reset_edge
        elif report.idle_edge is not None:
            last_edge = report.idle_edge
        else:
            last_edge = end_edge
        if plan.released and report.idle_edge is None and dplan.reset_edge is None:
            report.error("rst_domains never returned to all ones")

        # Compare D's pulses, scan enable, test points and scan data up to the exit
        if dplan.reset_edge is None:
            cycle_end = report.release_edge if report.release_edge is not None else last_edge
            last_pulse = self.check_pulses(plan, domain, report, isolate, cycle_end)
            first_shift = report.anchors[0] if report.anchors else None
            if dplan.first_shift_edge is not None and first_shift != dplan.first_shift_edge:
                report.error(f"first shift pulse of cut_clk[{domain}] at {first_shift}, "
                             f"expected {dplan.first_shift_edge}")
            self.check_scan_enable(plan, domain, report, isolate, cycle_end, last_pulse)
            self.check_test_points(plan, domain, report, isolate, last_edge)
            self.check_scan_data(plan, domain, report)
            self.check_exit(dplan, report, last_edge)

        # Keep every other domain running and untouched, and both invariants in every domain
        self.check_scope(dplan, report, last_edge)
        self.check_others(domain, report, plan.start_edge, last_edge)
        self.check_invariants(report, plan.start_edge, last_edge)
        return report

    def check_scope(self, dplan, report, last_edge):
        """rst_domains names D alone from the START edge until idle or rst_n."""
        plan, domain = dplan.plan, dplan.domain
        if 1 << domain == self.all_ones:
            return
        end_time = edge_time(last_edge) if dplan.reset_edge is None else edge_time(last_edge + 1)
        changes = [(t, new) for t, _, new in self.logs["rst_domains"].changes(
            edge_time(plan.start_edge), end_time)]
        expected_end = last_edge if dplan.reset_edge is None else None
        first_ok = changes and changes[0][1] == 1 << domain \
            and plan.start_edge <= changes[0][0] // CLOCK_PERIOD_PS <= plan.start_edge + 1
        last = changes[-1] if changes else None
        end_ok = len(changes) == 2 and last[1] == self.all_ones and (
            expected_end is None or last[0] // CLOCK_PERIOD_PS == expected_end)
        if not (first_ok and end_ok):
            report.error(f"rst_domains changes {[(t // CLOCK_PERIOD_PS, hex(v)) for t, v in changes]}, "
                         f"expected {1 << domain:#x} from the START edge {plan.start_edge} and all "
                         f"ones again at {expected_end if expected_end is not None else 'rst_n'}")

    def check_refused_scope(self, dplan, report, end_edge):
        """rst_domains names D alone, or no domain when D is past the table, from the START
        edge of a refused run until it is idle again, while rst_req stays low."""
        domain, start_edge = dplan.domain, dplan.plan.start_edge
        shown = (1 << domain) & self.all_ones
        changes = [(t // CLOCK_PERIOD_PS, new) for t, _, new in self.logs["rst_domains"].changes(
            edge_time(start_edge), edge_time(end_edge))]
        if shown == self.all_ones:
            expected_ok = not changes
        else:
            expected_ok = len(changes) == 2 and changes[0][1] == shown \
                and start_edge <= changes[0][0] <= start_edge + 1 \
                and changes[1][1] == self.all_ones
        if not expected_ok:
            report.error(f"refused run of domain {domain}: rst_domains changes "
                         f"{[(edge, hex(value)) for edge, value in changes]}, expected "
                         f"{shown:#x} from the START edge {start_edge} and all ones at idle")

    def check_untouched(self, report, start_edge, end_edge, label, names=None):
        """No CUT-side output changes and every domain keeps its mission clock."""
        for name in names or ("cut_domain_test", "cut_iso", "cut_test_mode", "cut_se", "cut_si",
                              "cut_tp_ctrl_en", "cut_tp_obs_en", "rst_req", "chan_strobe"):
            changes = self.logs[name].changes(edge_time(start_edge), edge_time(end_edge))
            if changes:
                report.error(f"{label}: {name} changed at edge {changes[0][0] // CLOCK_PERIOD_PS} "
                             f"from {changes[0][1]:#x} to {changes[0][2]:#x}")
        for d in range(self.num_domains):
            pulses = self.pulses(d, start_edge, end_edge)
            if pulses != list(range(start_edge, end_edge + 1)):
                missing = sorted(set(range(start_edge, end_edge + 1)) - set(pulses))
                report.error(f"{label}: cut_clk[{d}] missed {len(missing)} edges, first "
                             f"{missing[:4]}")

    def check_entry(self, plan, domain, report, isolate, exact=None):
        limit = 8 + 8 * plan.run.sessions + 2
        if exact is not None:
            if isolate != exact:
                report.error(f"cut_iso[{domain}] rose at {isolate}, expected {exact}")
        elif isolate - plan.start_edge > limit:
            report.error(f"cut_iso[{domain}] rose {isolate - plan.start_edge} cycles after "
                         f"START, more than the check allows ({limit})")
        entry = timeline.domain_entry_edges(isolate)
        pulses = self.pulses(domain, isolate, entry["scan_on"])
        expected = list(range(isolate, entry["close"] + 1))
        if pulses != expected:
            report.error(f"entry: cut_clk[{domain}] pulsed at {pulses} from the isolate edge "
                         f"{isolate}, expected mission pulses {expected} and then none")
        test_rises = rises_of(self.logs["cut_domain_test"], domain, plan.start_edge)
        if test_rises[:1] != [entry["test_mode"]]:
            report.error(f"cut_domain_test[{domain}] rose at {test_rises[:1]}, expected "
                         f"{entry['test_mode']}")
        scope = self.logs["rst_domains"].after_edge(isolate)
        if scope != 1 << domain:
            report.error(f"rst_domains is {scope:#x} at the isolate edge, expected "
                         f"{1 << domain:#x}")

    def check_pulses(self, plan, domain, report, isolate, end_edge):
        """Anchor every session at D's first shift pulse and compare D's pulses."""
        observed = self.pulses(domain, timeline.domain_entry_edges(isolate)["test_mode"], end_edge)
        expected = []
        cursor = timeline.domain_entry_edges(isolate)["scan_on"]
        for session_plan in plan.sessions:
            relative = session_plan.clock_edges(domain)
            later = [edge for edge in observed if edge > cursor]
            if not relative or not later:
                if relative:
                    report.error(f"session {session_plan.index} never pulsed")
                report.anchors.append(None)
                break
            anchor = min(later)
            report.anchors.append(anchor)
            gap = session_plan.timeline.window + (TAIL_MIN if session_plan.index else 0)
            if anchor - cursor < gap:
                report.error(f"session {session_plan.index} starts {anchor - cursor} cycles "
                             f"after the previous activity, expected at least {gap}")
            expected += [anchor + edge for edge in relative]
            cursor = anchor + relative[-1]
            report.periods[session_plan.index] = self.measure_periods(
                domain, [edge for edge in observed if anchor <= edge <= cursor])
        if observed != expected:
            extra = sorted(set(observed) - set(expected))
            missing = sorted(set(expected) - set(observed))
            report.error(f"cut_clk[{domain}]: {len(observed)} pulses observed, {len(expected)} "
                         f"expected, first unexpected {extra[:4]}, first missing {missing[:4]}")
        return cursor

    def measure_periods(self, domain, pulses):
        """Distances between the first shift pulses of successive loads, every L_D-th pulse
        taken under scan enable."""
        se_log = self.logs["cut_se"]
        shifts = [edge for edge in pulses if bit(se_log.before_edge(edge), domain)]
        starts = shifts[::self.tables["DOMAIN_CHAIN_LEN"][domain]]
        return sorted({b - a for a, b in zip(starts, starts[1:])})

    def check_scan_enable(self, plan, domain, report, isolate, end_edge, last_pulse):
        log = self.logs["cut_se"]
        observed = [(t // CLOCK_PERIOD_PS, bit(new, domain)) for t, old, new in
                    log.changes(edge_time(plan.start_edge), edge_time(end_edge))
                    if bit(old ^ new, domain)]
        if not observed or observed[-1][1] != 0:
            report.error(f"cut_se[{domain}] did not end low: {observed[-3:]}")
            return
        stop = report.stop_edge = observed[-1][0]
        if stop - last_pulse < (1 if plan.aborted else TAIL_MIN):
            report.error(f"stop {stop - last_pulse} cycles after the last pulse")
        expected = [(timeline.domain_entry_edges(isolate)["scan_on"], 1)]
        for session_plan, anchor in zip(plan.sessions, report.anchors):
            if anchor is not None:
                expected += [(anchor + edge, value) for edge, value in
                             session_plan.se_changes(domain)]
        expected.append((stop, 0))
        if observed != expected:
            index = next((i for i, (a, b) in enumerate(zip(observed, expected)) if a != b),
                         min(len(observed), len(expected)))
            report.error(f"cut_se[{domain}]: change {index} is "
                         f"{observed[index] if index < len(observed) else 'missing'}, expected "
                         f"{expected[index] if index < len(expected) else 'none'}")

    def check_test_points(self, plan, domain, report, isolate, last_edge):
        """Session 0's enables at the test mode step, each later session's in its lead-in,
        and none from the release on."""
        for name, key, table in (("cut_tp_ctrl_en", "tp_ctrl", "TP_CTRL_DOMAIN"),
                                 ("cut_tp_obs_en", "tp_obs", "TP_OBS_DOMAIN")):
            own = sum(1 << i for i, d in enumerate(self.tables[table]) if d == domain)
            log = self.logs[name]
            changes = [(t // CLOCK_PERIOD_PS, new) for t, _, new in
                       log.changes(edge_time(plan.start_edge), edge_time(last_edge))]
            steps, previous = [], 0
            for session_plan in plan.sessions:
                value = getattr(session_plan.session, key) & own
                if value != previous:
                    steps.append(value)
                    previous = value
            if report.release_edge is not None and previous:
                steps.append(0)
            if [value for _, value in changes] != steps:
                report.error(f"{name}: values {[hex(v) for _, v in changes]}, expected "
                             f"{[hex(v) for v in steps]}")
                continue
            if changes and plan.sessions and getattr(plan.sessions[0].session, key) & own:
                test_mode = timeline.domain_entry_edges(isolate)["test_mode"]
                if changes[0][0] != test_mode:
                    report.error(f"{name} took session 0's enables at edge {changes[0][0]}, "
                                 f"expected {test_mode}")
            if report.release_edge is not None and previous and changes[-1][0] != report.release_edge:
                report.error(f"{name} cleared at edge {changes[-1][0]}, expected the release "
                             f"edge {report.release_edge}")

    def check_scan_data(self, plan, domain, report):
        """cut_si on every chain and cut_so on D's chains against the model's trace."""
        si_log, so_log = self.logs["cut_si"], self.logs["cut_so"]
        own = sum(1 << c for c, d in enumerate(self.tables["CHAIN_DOMAIN"]) if d == domain)
        mismatches = 0
        for session_plan, anchor in zip(plan.sessions, report.anchors):
            if anchor is None or plan.result is None or session_plan.index >= len(plan.result.sessions):
                continue
            trace = plan.result.sessions[session_plan.index].trace
            load_timeline = session_plan.timeline
            length = load_timeline.length
            period, div, half = load_timeline.period, load_timeline.div, load_timeline.half
            for load in range(min(session_plan.loads, len(trace.load_slices))):
                origin = anchor + load * period
                expected = pack_bits(trace.load_slices[load])
                for t in range(length):
                    report.slices_checked += 1
                    observed = si_log.before_edge(origin + t * div)
                    if observed != expected[t]:
                        mismatches += 1
                        if mismatches <= ERROR_LIMIT:
                            report.error(f"cut_si session {session_plan.index} load {load} "
                                         f"slice {t}: {observed:#x}, expected {expected[t]:#x}")
                if load == 0 or load >= len(trace.unload_slices):
                    continue
                unload = trace.unload_slices[load]
                values = pack_bits(unload == 1)
                known = pack_bits(unload != 2)
                for t in range(length):
                    mask = known[t] & own
                    observed = so_log.before_edge(origin + t * div - half)
                    report.unload_bits_checked += bin(mask).count("1")
                    if (observed ^ values[t]) & mask:
                        mismatches += 1
                        if mismatches <= ERROR_LIMIT:
                            report.error(f"cut_so session {session_plan.index} load {load} "
                                         f"slice {t}: {observed:#x}, expected {values[t]:#x} "
                                         f"under {mask:#x}")
        if mismatches > ERROR_LIMIT:
            report.error(f"{mismatches} scan data mismatches in all")

    def check_exit(self, dplan, report, last_edge):
        plan, domain = dplan.plan, dplan.domain
        stop = report.stop_edge
        if stop is None:
            return
        request = [(t // CLOCK_PERIOD_PS, new) for t, _, new in
                   self.logs["rst_req"].changes(edge_time(stop), edge_time(last_edge + 4))]
        rises = [edge for edge, value in request if value]
        falls = [edge for edge, value in request if not value]
        if rises[:1] != [stop + 1]:
            report.error(f"rst_req rose at {rises[:1]}, expected {stop + 1}")
        for rise in rises:
            scope = self.logs["rst_domains"].after_edge(rise)
            if scope != 1 << domain:
                report.error(f"rst_domains is {scope:#x} when rst_req rises at {rise}, expected "
                             f"{1 << domain:#x}")

        # Check each retry: rst_req falls at K + 1 and rises once the synchronized rst_ack is low
        ack_log = self.logs["rst_ack"]
        for index, taken in enumerate(dplan.retry_edges):
            drops = [t for t, _, new in ack_log.changes(edge_time(stop), edge_time(taken + 1))
                     if not new]
            retry = timeline.handshake_retry_edges(taken, port_edge(drops[-1]) if drops else None)
            if retry["request_low"] not in falls:
                report.error(f"retry {index} taken at edge {taken}: rst_req fell at "
                             f"{[e for e in falls if e > taken][:1]}, expected "
                             f"{retry['request_low']}")
            if retry["request_high"] not in rises:
                report.error(f"retry {index}: rst_req rose at "
                             f"{[e for e in rises if e > taken][:1]}, expected "
                             f"{retry['request_high']}")
        if not plan.released:
            if report.release_edge is not None:
                report.error(f"cut_domain_test[{domain}] fell at {report.release_edge} without "
                             "rst_ack")
            return

        # Take the exit steps from the rst_ack edges of the last request
        release = report.release_edge
        last_rise = max([edge for edge in rises if release is None or edge < release],
                        default=stop)
        acks = [t for t, _, new in ack_log.changes(edge_time(last_rise)) if new]
        if release is None or not acks:
            report.error(f"no release: cut_domain_test[{domain}] fell at {release}, rst_ack "
                         f"rose at {acks[:1]}")
            return
        drops = [t for t, _, new in ack_log.changes(acks[0]) if not new]
        exit_edges = timeline.domain_exit_edges(stop, port_edge(acks[0]),
                                                port_edge(drops[0]) if drops else None)
        if release != exit_edges["release"]:
            report.error(f"release at edge {release}, expected {exit_edges['release']} for "
                         f"rst_ack rising at {acks[0]} ps")
        clocks = self.pulses(domain, release, release + 2)
        if clocks != [release + 1, release + 2]:
            report.error(f"cut_clk[{domain}] pulsed at {clocks} after the release at {release}, "
                         f"expected {[release + 1, release + 2]}")
        iso_falls = falls_of(self.logs["cut_iso"], domain, release)
        if iso_falls[:1] != [exit_edges["unisolate"]]:
            report.error(f"cut_iso[{domain}] fell at {iso_falls[:1]}, expected "
                         f"{exit_edges['unisolate']}")
        end_request = [edge for edge in falls if edge >= release]
        if end_request[:1] != [exit_edges["end_request"]]:
            report.error(f"rst_req fell at {end_request[:1]}, expected "
                         f"{exit_edges['end_request']}")
        if exit_edges["idle"] is not None and report.idle_edge != exit_edges["idle"]:
            report.error(f"idle at {report.idle_edge} (rst_domains all ones), expected "
                         f"{exit_edges['idle']} for rst_ack falling at {drops[0]} ps")

    def check_others(self, domain, report, start_edge, last_edge):
        """Every other domain keeps its clock and sees no control bit from the block."""
        other = self.all_ones & ~(1 << domain)
        for name in ("cut_se", "cut_domain_test", "cut_iso"):
            log = self.logs[name]
            if log.before_edge(start_edge) & other:
                report.error(f"{name} is {log.before_edge(start_edge):#x} at START")
            for t, _, new in log.changes(edge_time(start_edge), edge_time(last_edge)):
                if new & other:
                    report.error(f"{name} is {new:#x} at edge {t // CLOCK_PERIOD_PS}, with "
                                 f"bits of running domains")
                    break
        for name, table in (("cut_tp_ctrl_en", "TP_CTRL_DOMAIN"), ("cut_tp_obs_en", "TP_OBS_DOMAIN")):
            foreign = sum(1 << i for i, d in enumerate(self.tables[table]) if d != domain)
            for t, _, new in self.logs[name].changes(edge_time(start_edge), edge_time(last_edge)):
                if new & foreign:
                    report.error(f"{name} is {new:#x} at edge {t // CLOCK_PERIOD_PS}, with "
                                 f"points of running domains")
                    break
        if self.logs["cut_test_mode"].changes(edge_time(start_edge), edge_time(last_edge)):
            report.error("cut_test_mode changed in a run of one domain")
        for d in range(self.num_domains):
            if d == domain:
                continue
            pulses = self.pulses(d, start_edge, last_edge)
            if pulses != list(range(start_edge, last_edge + 1)):
                missing = sorted(set(range(start_edge, last_edge + 1)) - set(pulses))
                report.error(f"cut_clk[{d}] missed {len(missing)} edges of the run, first "
                             f"{missing[:4]}")

    def check_invariants(self, report, start_edge, last_edge):
        """cut_domain_test[d] falls only under rst_n or rst_ack with rst_domains[d], and with
        cut_se[d] low; cut_se[d] is high only with cut_domain_test[d]."""
        test_log, se_log = self.logs["cut_domain_test"], self.logs["cut_se"]
        for d in range(self.num_domains):
            for t in test_log.bit_edges(d, False, edge_time(start_edge), edge_time(last_edge)):
                reset = not self.logs["rst_n"].at(t)
                acknowledged = self.logs["rst_ack"].at(t) and bit(self.logs["rst_domains"].before(t), d)
                if not (reset or acknowledged):
                    report.error(f"cut_domain_test[{d}] fell at {t} ps without rst_n or rst_ack "
                                 "with its rst_domains bit")
                if bit(se_log.at(t), d):
                    report.error(f"cut_domain_test[{d}] fell at {t} ps with cut_se[{d}] high")
            for t in se_log.bit_edges(d, True, edge_time(start_edge), edge_time(last_edge)):
                if not bit(test_log.at(t), d):
                    report.error(f"cut_se[{d}] rose at {t} ps with cut_domain_test[{d}] low")


class DomainBase(BdfTest):
    """Runs of one domain against the model, with the mission twin beside the CUT."""

    def build_phase(self):
        super().build_phase()
        self.tables = self.domain_tables()
        self.domain_checker = None

    def domain_tables(self):
        """The model's domain tables of this build and CUT, also put into the parameters so
        that every timeline is taken at L_D."""
        tables = build_params.domain_tables({**self.params, **self.cut_model.model_params()})
        self.params.update(tables)
        return tables

    async def run_phase(self):
        self.domain_checker = DomainChecker(self.env.cut.logs, self.params, self.tables)
        await super().run_phase()

    # Configuration

    def domains_with_chains(self):
        return sorted(set(self.tables["CHAIN_DOMAIN"]))

    def own_points(self, kind, domain):
        table = "TP_CTRL_DOMAIN" if kind == "NUM_TP_CTRL" else "TP_OBS_DOMAIN"
        return sum(1 << i for i, d in enumerate(self.tables[table]) if d == domain)

    def domain_session(self, domain, **fields):
        """A BIST session on domain alone, with random enables of its own test points."""
        values = dict(domains=1 << domain, patterns=3,
                      tp_ctrl=self.tp_value("NUM_TP_CTRL") & self.own_points("NUM_TP_CTRL", domain),
                      tp_obs=self.tp_value("NUM_TP_OBS") & self.own_points("NUM_TP_OBS", domain))
        if self.build.ref_cut:
            values.update(REFERENCE_PROGRAM)
        values.update(fields)
        return Session(**values)

    def static_mask(self):
        return self.cut_model.static_mask() if self.build.ref_cut else 0

    def domain_run(self, domain, sessions, **fields):
        values = dict(sessions=len(sessions), seeds=self.random_seeds(), scope=1, domain=domain,
                      static_mask=self.static_mask())
        values.update(fields)
        return Globals(**values)

    def padded(self, sessions):
        return sessions + [sessions[-1]] * (self.params["NUM_SESSIONS"] - len(sessions))

    # Mission twin

    def twin_enable(self, mask):
        self.env.twin.enable(mask)

    def twin_counts(self):
        return self.env.twin.counts()

    async def twin_settled(self, label, cycles=64):
        """Compare every domain with the twin for some cycles and expect no difference."""
        self.twin_enable(0)
        await wait_cycles(2)
        self.twin_enable(self.all_domains())
        await wait_cycles(cycles)
        counts = self.twin_counts()
        self.expect(not any(counts), f"{label}: twin differences per domain {counts} over "
                                     f"{cycles} mission cycles")
        self.twin_enable(0)
        return counts

    # Runs

    def domain_plan(self, domain, run, sessions, result, start_edge, abort=None, **flags):
        return DomainPlan(domain, self.plan(run, sessions, result, start_edge, abort=abort, **flags))

    async def check_status(self, domain, label):
        """STATUS while busy: busy, scope 1, D, and test mode as cut_domain_test shows it."""
        transfer = await self.regs.access(False, regs.STATUS)
        status = transfer.prdata
        if not status & regs.STATUS_BUSY:
            return False
        self.expect(status & STATUS_SCOPE and (status >> STATUS_DOMAIN_LSB) & 7 == domain,
                    f"{label}: STATUS {status:#x} while busy, expected scope 1 and D {domain}")
        log = self.env.cut["cut_domain_test"]
        window = log.changes(edge_time(transfer.setup_edge - 2), edge_time(transfer.complete_edge))
        if not window:
            expected = int(bool(log.before_edge(transfer.complete_edge)))
            self.expect(bool(status & regs.STATUS_TEST_MODE) == bool(expected),
                        f"{label}: STATUS {status:#x} bit 1 with cut_domain_test "
                        f"{log.before_edge(transfer.complete_edge):#x}")
        return True

    async def wait_domain_idle(self, domain, limit_cycles, label):
        """Poll STATUS until busy falls, checking the scope fields on every read."""
        deadline = current_cycle() + limit_cycles
        reads = 0
        while await self.check_status(domain, label):
            reads += 1
            if current_cycle() > deadline:
                raise AssertionError(f"{label}: still busy after {limit_cycles} cycles")
            await wait_cycles(64)
        return reads

    async def finish_domain(self, dplan, label):
        """Check a finished run of one domain and read every result back."""
        report = self.domain_checker.check(dplan, current_cycle())
        await self.check_results(dplan.plan, report, label)
        self.progress(f"{label}: {len(report.errors)} errors, isolate {report.isolate_edge}, "
                      f"release {report.release_edge}, idle {report.idle_edge}, "
                      f"{report.slices_checked} load slices and {report.unload_bits_checked} "
                      f"unload bits compared")
        return report

    async def start_domain(self, domain, run, sessions, label):
        """Program a run of domain, check RUN_CFG and START it with the other domains compared
        with the twin and domain itself compared to show that the counters see a difference."""
        await self.program(run, self.padded(sessions))
        run_cfg = await self.regs.read(regs.RUN_CFG)
        self.expect(run_cfg & regs.RUN_SCOPE and (run_cfg & regs.RUN_DOMAIN_MASK) >> regs.RUN_DOMAIN_LSB == domain,
                    f"{label}: RUN_CFG {run_cfg:#x} does not select a run of domain {domain}")
        self.twin_enable(0)
        await wait_cycles(2)
        self.twin_enable(self.all_domains())
        return await self.start()

    def check_twin_run(self, domain, label, expect_domain_differs=True):
        counts = self.twin_counts()
        others = [count for d, count in enumerate(counts) if d != domain]
        self.expect(not any(others), f"{label}: twin differences of the running domains "
                                     f"{counts} (domain {domain} under test)")
        if expect_domain_differs:
            self.expect(counts[domain] > 0, f"{label}: domain {domain} never differed from "
                                            "the twin although it was scanned")
        self.twin_enable(0)
        return counts

    async def run_domain(self, domain, sessions, label, **fields):
        """Program, start and check one run of domain that goes to its end."""
        run = self.domain_run(domain, sessions, **fields)
        self.with_goldens(run, self.padded(sessions))
        result = self.model.run(run, self.padded(sessions), self.cut_model)
        self.expect(not result.error_code, f"{label}: the model refuses the run with code "
                                           f"{result.error_code}")
        start_edge = await self.start_domain(domain, run, sessions, label)
        self.progress(f"{label}: started at edge {start_edge}")
        reads = await self.wait_domain_idle(domain, self.run_cycles(run, self.padded(sessions)),
                                            label)
        self.expect(reads > 0, f"{label}: STATUS never showed the run busy")
        counts = self.check_twin_run(domain, label)
        dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge)
        report = await self.finish_domain(dplan, label)
        await self.twin_settled(f"{label}, after the exit")
        self.progress(f"{label}: twin differences {counts}")
        return run, result, report

    async def whole_chip(self, label):
        """A whole-chip run on every domain, returning the model's last signatures and the
        ones read back."""
        p = self.params
        count = min(2, p["NUM_SESSIONS"])
        fields = dict(REFERENCE_PROGRAM, domains=REFERENCE_DOMAINS) if self.build.ref_cut else {}
        sessions = [self.session(patterns=3, checkpoint=1, **fields),
                    self.session(patterns=2, seed_base=min(1, p["NUM_SEEDS"] - 1), golden_base=3,
                                 **fields)][:count]
        for session, (tp_ctrl, tp_obs) in zip(sessions, self.fixed_points):
            session.tp_ctrl, session.tp_obs = tp_ctrl, tp_obs
        run = Globals(sessions=count, seeds=self.fixed_seeds, irq_en=regs.STICKY_DONE,
                      static_mask=self.static_mask())
        self.with_goldens(run, self.padded(sessions))
        start_edge = current_cycle()
        result, _ = await self.run_and_check(run, self.padded(sessions), label,
                                             irq_done_only=True)
        self.check_whole_chip_domains(label, start_edge, current_cycle())
        read_back = []
        for session in range(count):
            low = await self.regs.read(regs.result_address(session, regs.LAST_SIG_LO))
            high = await self.regs.read(regs.result_address(session, regs.LAST_SIG_HI))
            read_back.append(low | high << 32)
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        return [record.last_signature for record in result.records[:count]], read_back

    def check_whole_chip_domains(self, label, start_edge, end_edge):
        """In a whole-chip run every cut_domain_test bit follows cut_test_mode, cut_iso stays
        low and rst_domains stays all ones, and the per-domain invariants hold."""
        logs = self.env.cut.logs
        start, end = edge_time(start_edge), edge_time(end_edge)
        mode_changes = [(t, self.all_domains() * new) for t, _, new in
                        logs["cut_test_mode"].changes(start, end)]
        test_changes = [(t, new) for t, _, new in logs["cut_domain_test"].changes(start, end)]
        self.expect(test_changes == mode_changes and mode_changes,
                    f"{label}: cut_domain_test changes {test_changes[:4]}, cut_test_mode "
                    f"changes {mode_changes[:4]}")
        for name, value in (("cut_iso", 0), ("rst_domains", self.all_domains())):
            changes = logs[name].changes(start, end)
            self.expect(not changes and logs[name].before(start) == value,
                        f"{label}: {name} is {logs[name].before(start):#x} and changes "
                        f"{changes[:2]}, expected {value:#x} throughout")
        report = DomainReport()
        self.domain_checker.check_invariants(report, start_edge, end_edge)
        for message in report.errors:
            self.fail(f"{label}: {message}")

    def retry_run(self, label):
        """A whole-chip run of one short session that raises the handshake timeout
        interrupt, padded to every session, with the model's result."""
        self.prepare_whole_chip()
        fields = dict(REFERENCE_PROGRAM, domains=REFERENCE_DOMAINS) if self.build.ref_cut else {}
        sessions = self.padded([self.session(patterns=2, **fields)])
        run = Globals(sessions=1, seeds=self.fixed_seeds, irq_en=regs.STICKY_HANDSHAKE_TIMEOUT,
                      static_mask=self.static_mask())
        self.with_goldens(run, sessions)
        result = self.model.run(run, sessions, self.cut_model)
        self.expect(not result.error_code, f"{label}: the model refuses the run")
        return run, sessions, result

    async def withheld_past_timeout(self, run, sessions, label):
        """Start the run with rst_ack withheld and wait past the handshake timeout of its
        request. Returns the START edge and the edge at which rst_req rose."""
        cut = self.env.cut
        self.env.reset_controller.withhold()
        await self.program(run, sessions)
        start_edge = await self.start()
        request = await cut.wait_for("rst_req", lambda value: value == 1,
                                     self.run_cycles(run, sessions))
        self.progress(f"{label}: started at edge {start_edge}, rst_req high at edge {request}")
        await wait_cycles(HANDSHAKE_LIMIT + 8 - (current_cycle() - request))
        sticky = await self.regs.read(regs.STICKY)
        self.expect(sticky & regs.STICKY_HANDSHAKE_TIMEOUT and not sticky & regs.STICKY_DONE,
                    f"{label}: STICKY {sticky:#x} after the handshake timeout")
        return start_edge, request

    def request_edges(self, request):
        """Edges at which rst_req fell and rose after the edge that raised it."""
        changes = self.env.cut.logs["rst_req"].changes(edge_time(request + 1))
        falls = [t // CLOCK_PERIOD_PS for t, _, new in changes if not new]
        rises = [t // CLOCK_PERIOD_PS for t, _, new in changes if new]
        return falls, rises

    def check_retried_exit(self, label, start_edge, rises):
        """Test mode stays up until the retried request, and the domains follow the run."""
        mode_falls = [t // CLOCK_PERIOD_PS for t, _, new in
                      self.env.cut.logs["cut_test_mode"].changes(edge_time(start_edge))
                      if not new]
        self.expect(mode_falls and rises and mode_falls[0] > rises[0],
                    f"{label}: cut_test_mode fell at {mode_falls[:1]}, before the new request")
        self.check_whole_chip_domains(label, start_edge, current_cycle())

    async def check_retried_result(self, result, label):
        """Compare the signature and STICKY of a whole-chip run that timed out in its
        handshake with the model, clear STICKY and return the model's record."""
        record = result.records[0]
        low = await self.regs.read(regs.result_address(0, regs.LAST_SIG_LO))
        high = await self.regs.read(regs.result_address(0, regs.LAST_SIG_HI))
        self.expect(low | high << 32 == record.last_signature,
                    f"{label}: LAST_SIG {low | high << 32:#x}, model {record.last_signature:#x}")
        expected = result.sticky | regs.STICKY_HANDSHAKE_TIMEOUT
        sticky = await self.regs.read(regs.STICKY)
        self.expect(sticky == expected, f"{label}: STICKY {sticky:#x}, expected {expected:#x}")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        return record

    def prepare_whole_chip(self):
        self.fixed_seeds = self.random_seeds()
        self.fixed_points = [(self.tp_value("NUM_TP_CTRL"), self.tp_value("NUM_TP_OBS"))
                             for _ in range(2)]
        if self.build.ref_cut:
            self.fixed_points = [(0xFFFF, 0xFFFF)] * 2

    async def cold_reset(self, label, cycles=6):
        """Pull rst_n and every functional reset, check the outputs at once and the domain
        clocks during the reset, and release. Returns the reset and release edges."""
        dut = cocotb.top
        self.twin_enable(0)
        dut.rst_n.value = 0
        dut.func_rst_n.value = 0

        # Expect every output at its reset value at once
        await ReadOnly()
        reset_edge = current_cycle()
        for name in ("cut_se", "cut_si", "cut_test_mode", "cut_tp_ctrl_en", "cut_tp_obs_en",
                     "cut_domain_test", "cut_iso", "rst_req", "irq", "chan_strobe", "PREADY",
                     "PSLVERR", "PRDATA"):
            value = read_value(getattr(dut, name))
            self.expect(value == 0, f"{label}: {name} is {value:#x} while rst_n is low")
        self.expect(read_value(dut.rst_domains) == self.all_domains(),
                    f"{label}: rst_domains is {read_value(dut.rst_domains):#x} while rst_n is low")
        self.mirror.reset()
        self.env.scoreboard.mode = "idle"
        await wait_cycles(cycles)
        for d in range(self.params["NUM_DOMAINS"]):
            pulses = self.env.cut.pulses(d, reset_edge + 1, reset_edge + cycles)
            self.expect(pulses == list(range(reset_edge + 1, reset_edge + cycles + 1)),
                        f"{label}: cut_clk[{d}] pulsed at {pulses} during reset")
        dut.rst_n.value = 1
        dut.func_rst_n.value = self.all_domains()
        return reset_edge, current_cycle()


# Runs of every domain


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainRunTest(DomainBase):
    """A whole-chip run, a run of each domain, and the whole-chip run again."""

    async def scenario(self):
        self.prepare_whole_chip()
        before, read_before = await self.whole_chip("whole chip before")
        await self.twin_settled("after the whole-chip run")

        # Run each domain that has chains
        patterns = 2 if self.params["MAX_CHAIN_LEN"] >= 256 else 4
        for domain in self.domains_with_chains():
            sessions = [self.domain_session(domain, patterns=patterns, checkpoint=1),
                        self.domain_session(domain, patterns=2, golden_base=patterns, fill=2,
                                            seed_base=min(1, self.params["NUM_SEEDS"] - 1))]
            sessions = sessions[:self.params["NUM_SESSIONS"]]
            if self.params["GOLDEN_DEPTH"] < patterns + 2:
                sessions = [replace(session, checkpoint=0, golden_base=0) for session in sessions]
            await self.run_domain(domain, sessions, f"run of domain {domain}",
                                  irq_en=regs.STICKY_DONE)
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)

        # Expect the whole-chip run to give the same signatures again
        after, read_after = await self.whole_chip("whole chip after")
        self.expect(before == after, f"the model's whole-chip signatures changed: "
                                     f"{[hex(s) for s in before]} and {[hex(s) for s in after]}")
        self.expect(read_before == read_after,
                    f"whole-chip signatures read back {[hex(s) for s in read_before]} before the "
                    f"runs of one domain and {[hex(s) for s in read_after]} after them")
        self.progress(f"whole-chip signatures {[hex(s) for s in read_after]} before and after "
                      "the runs of one domain")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainPointsTest(DomainBase):
    """A run of each domain with every control and observe point of that domain enabled."""

    async def scenario(self):
        for domain in self.domains_with_chains():
            sessions = [self.domain_session(domain, patterns=2,
                                            tp_ctrl=self.own_points("NUM_TP_CTRL", domain),
                                            tp_obs=self.own_points("NUM_TP_OBS", domain))]
            await self.run_domain(domain, sessions, f"run of domain {domain} with its points",
                                  irq_en=regs.STICKY_DONE)
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)


# Exit of the synchronously resetting domain


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class SyncExitTest(DomainBase):
    """A run of domain 1 of the reference CUT, which resets synchronously, with a slow
    reset controller so that the exit spans many cycles."""

    DOMAIN = 1

    async def scenario(self):
        responder = self.env.reset_controller
        for delay in ((2, 2), (30, 40)):
            responder.prompt_range = delay
            sessions = [self.domain_session(self.DOMAIN, patterns=2, tp_ctrl=0)]
            _, _, report = await self.run_domain(self.DOMAIN, sessions,
                                                 f"run of domain {self.DOMAIN}, rst_ack after "
                                                 f"{delay[0]} cycles")
            if report.release_edge is not None and report.idle_edge is not None:
                self.progress(f"exit spans edges {report.stop_edge} to {report.idle_edge}, "
                              f"every running flop compared with the twin")
        responder.prompt_range = (2, 12)


# Handshake retry


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class HandshakeRetryTest(DomainBase):
    """A reset controller that withholds rst_ack, the handshake timeout, an early ABORT
    that is ignored and then the ABORT key as a retry."""

    async def scenario(self):
        dut = cocotb.top
        responder = self.env.reset_controller
        domain = self.params["NUM_DOMAINS"] - 1
        label = f"retry in a run of domain {domain}"
        sessions = [self.domain_session(domain, patterns=2)]
        run = self.domain_run(domain, sessions, irq_en=regs.STICKY_HANDSHAKE_TIMEOUT)
        self.with_goldens(run, self.padded(sessions))
        result = self.model.run(run, self.padded(sessions), self.cut_model)
        result.sticky |= regs.STICKY_HANDSHAKE_TIMEOUT

        # Withhold rst_ack and wait for the request
        responder.withhold()
        start_edge = await self.start_domain(domain, run, sessions, label)
        request = await self.env.cut.wait_for("rst_req", lambda value: value == 1,
                                              self.run_cycles(run, self.padded(sessions)))
        self.progress(f"{label}: rst_req high at edge {request}, rst_ack withheld")

        # Send ABORT before the timeout and expect it ignored
        early = await self.regs.write(regs.CTRL, regs.ABORT_KEY)
        self.expect(not early.pslverr, f"{label}: ABORT before the timeout got PSLVERR")
        await wait_cycles(8)
        self.expect(not self.env.cut["rst_req"].changes(edge_time(request + 1)),
                    f"{label}: rst_req changed after an ABORT before the timeout")

        # Wait for the timeout and check the stopped, isolated domain
        await wait_cycles(HANDSHAKE_LIMIT + 8 - (current_cycle() - request))
        sticky = await self.regs.read(regs.STICKY)
        self.expect(sticky & regs.STICKY_HANDSHAKE_TIMEOUT and not sticky & regs.STICKY_DONE,
                    f"{label}: STICKY {sticky:#x} after the handshake timeout")
        self.expect(self.env.cut["irq"].value == 1, f"{label}: irq low after the timeout")
        status = await self.regs.read(regs.STATUS)
        self.expect(status & regs.STATUS_BUSY and status & STATUS_SCOPE,
                    f"{label}: STATUS {status:#x} after the timeout")
        now = current_cycle()
        self.expect(self.env.cut.pulses(domain, request, now) == [],
                    f"{label}: cut_clk[{domain}] pulsed while waiting for rst_ack")
        self.expect(bit(self.env.cut["cut_iso"].value, domain) == 1
                    and bit(self.env.cut["cut_domain_test"].value, domain) == 1,
                    f"{label}: domain {domain} left isolation or test mode without rst_ack")

        # Retry with the ABORT key and answer the new request
        retry = await self.regs.write(regs.CTRL, regs.ABORT_KEY)
        self.expect(not retry.pslverr, f"{label}: the retry write got PSLVERR")
        responder.answer()
        taken = retry.complete_edge - 1
        self.progress(f"{label}: retry taken at edge {taken}")
        await self.wait_domain_idle(domain, 400, label)
        counts = self.check_twin_run(domain, label)
        dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge)
        dplan.retry_edges = [taken]
        report = await self.finish_domain(dplan, label)
        self.expect(self.mirror.sticky & regs.STICKY_HANDSHAKE_TIMEOUT,
                    f"{label}: the model's STICKY {self.mirror.sticky:#x} lacks bit 5")
        sticky = await self.regs.read(regs.STICKY)
        self.expect(sticky & regs.STICKY_HANDSHAKE_TIMEOUT and sticky & regs.STICKY_DONE,
                    f"{label}: STICKY {sticky:#x} after the run, expected bit 5 and done")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

        # Expect D back through its reset and equal to the twin
        await self.twin_settled(f"{label}, after the exit")
        self.expect(read_value(dut.func_rst_n) == self.all_domains(),
                    f"{label}: func_rst_n is {read_value(dut.func_rst_n):#x} after the exit")
        self.progress(f"{label}: idle at edge {report.idle_edge}, twin differences {counts}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ChipRetryTest(DomainBase):
    """A whole-chip run whose reset controller withholds rst_ack past the handshake timeout,
    then the ABORT key as a retry of the whole-chip request."""

    async def scenario(self):
        responder = self.env.reset_controller
        cut = self.env.cut
        label = "retry in a whole-chip run"
        run, sessions, result = self.retry_run(label)

        # Withhold rst_ack past the handshake timeout and check that the chip stays in test
        start_edge, request = await self.withheld_past_timeout(run, sessions, label)
        self.expect(cut["cut_test_mode"].value == 1 and cut["rst_req"].value == 1,
                    f"{label}: test mode or rst_req dropped without rst_ack")

        # Retry with the ABORT key and answer the new request
        retry = await self.regs.write(regs.CTRL, regs.ABORT_KEY)
        self.expect(not retry.pslverr, f"{label}: the retry write got PSLVERR")
        taken = retry.complete_edge - 1
        responder.answer()
        await self.wait_idle(400)
        self.env.scoreboard.mode = "idle"

        # Expect rst_req low at K + 1 and high again before the release
        falls, rises = self.request_edges(request)
        self.expect(falls and falls[0] == taken + 1,
                    f"{label}: rst_req fell at {falls[:1]}, retry taken at edge {taken}")
        self.expect(rises and falls and falls[0] < rises[0] < falls[-1],
                    f"{label}: rst_req rises {rises[:2]} and falls {falls[:2]} after the retry")
        self.check_retried_exit(label, start_edge, rises)

        record = await self.check_retried_result(result, label)
        self.progress(f"{label}: retry taken at edge {taken}, rst_req rose again at "
                      f"{rises[:1]}, signature {record.last_signature:#x}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ChipHeldAnswerRetryTest(DomainBase):
    """A whole-chip retry that meets the old answer: rst_ack is withheld past the handshake
    timeout and rises in the cycle that ends at the edge K that takes the ABORT key. The
    retry drops rst_req at K + 1 and then waits with it low while rst_ack stays high for
    two of the longest pattern periods at DIV 8, longer than an abort in a session may
    take to reach the request, and a second ABORT key in that wait is ignored. rst_req
    rises again once the synchronized rst_ack is low, and the run ends through the new
    request with the model's signature."""

    async def scenario(self):
        responder = self.env.reset_controller
        label = "retry with the old answer held"
        run, sessions, result = self.retry_run(label)
        held_cycles = 2 * (self.params["MAX_CHAIN_LEN"] * 8 + 127)

        # Withhold rst_ack past the handshake timeout
        start_edge, request = await self.withheld_past_timeout(run, sessions, label)

        # Raise rst_ack in the cycle that ends at the edge that takes the key and hold it
        access_edges = await self.access_edges()
        planned = current_cycle() + 8
        answer = cocotb.start_soon(self.held_answer(planned, held_cycles))
        taken = await self.abort_taken_at(planned, access_edges, label)

        # Send the key again while the retry waits
        await wait_cycles(16)
        again = await self.regs.write(regs.CTRL, regs.ABORT_KEY)
        self.expect(not again.pslverr, f"{label}: the second key got PSLVERR")
        ack_low = await answer
        responder.answer()
        await self.wait_idle(400)
        self.env.scoreboard.mode = "idle"

        # rst_req low from K + 1 until the synchronized rst_ack is low
        edges = timeline.handshake_retry_edges(taken, ack_low)
        falls, rises = self.request_edges(request)
        self.expect(falls[:1] == [edges["request_low"]] and
                    rises[:1] == [edges["request_high"]],
                    f"{label}: rst_req fell at {falls[:1]} and rose at {rises[:1]}, expected "
                    f"{edges['request_low']} and {edges['request_high']} for the key at {taken} "
                    f"and rst_ack low from edge {ack_low}")
        self.check_retried_exit(label, start_edge, rises)

        record = await self.check_retried_result(result, label)
        self.progress(f"{label}: retry taken at edge {taken}, second key at edge "
                      f"{again.complete_edge - 1}, rst_req low for "
                      f"{rises[0] - falls[0] if rises and falls else '-'} cycles, signature "
                      f"{record.last_signature:#x}")

    async def held_answer(self, first_edge, cycles):
        """Drive rst_ack high from the cycle that ends at first_edge for cycles cycles.
        Returns the first edge that samples it low again."""
        dut = cocotb.top
        await wait_until(edge_time(first_edge - 1) + HALF_PERIOD_PS)
        dut.rst_ack.value = 1
        await wait_cycles(cycles)
        dut.rst_ack.value = 0
        return port_edge(now())


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class BridgeRetryTest(DomainBase, JtagTest):
    """A run of D started over APB whose reset controller withholds rst_ack, with two
    handshake timeouts, each followed by the ABORT key through the bridge as the retry. An
    ABORT before each timeout is ignored."""

    async def jtag_scenario(self):
        dut = cocotb.top
        cut = self.env.cut
        responder = self.env.reset_controller
        domain = 0
        label = f"retry through the bridge in a run of domain {domain}"
        await self.set_tck(BOUND_TCK_PERIOD_PS)
        await self.port.open_sibs({0})
        sessions = [self.domain_session(domain, patterns=2)]
        run = self.domain_run(domain, sessions, irq_en=regs.STICKY_HANDSHAKE_TIMEOUT)
        self.with_goldens(run, self.padded(sessions))
        result = self.model.run(run, self.padded(sessions), self.cut_model)
        result.sticky |= regs.STICKY_HANDSHAKE_TIMEOUT

        # Withhold rst_ack and wait for the request
        responder.withhold()
        start_edge = await self.start_domain(domain, run, sessions, label)
        request = await cut.wait_for("rst_req", lambda value: value == 1,
                                     self.run_cycles(run, self.padded(sessions)))
        self.progress(f"{label}: rst_req high at edge {request}, rst_ack withheld")

        # Send ABORT through the bridge before the first timeout and expect it ignored
        early = await self.bridge_write(regs.CTRL, regs.ABORT_KEY, label="early ABORT")
        self.expect(early.status == STATUS_DONE,
                    f"{label}: ABORT through the bridge before the timeout ended "
                    f"{early.status_name}")
        await self.expect_request_held(request, label, "an ABORT through the bridge")

        # Time out twice, the second time in the wait that the first retry restarts
        taken = []
        for attempt in range(2):
            await self.expect_timeout(domain, request, f"{label}, timeout {attempt}")
            if attempt:
                answering = cocotb.start_soon(self.answer_after_fall(responder))
            taken.append(await self.bridge_retry(request, f"{label}, retry {attempt}"))
            if attempt:
                break

            # Send ABORT over APB in the new wait before its timeout and expect it ignored
            request = await cut.wait_for("rst_req", lambda value: value == 1, 40)
            early = await self.regs.write(regs.CTRL, regs.ABORT_KEY)
            self.expect(not early.pslverr, f"{label}: ABORT in the restarted wait got PSLVERR")
            await self.expect_request_held(request, label, "an ABORT in the restarted wait")
        await self.wait_domain_idle(domain, 800, label)
        answering.kill()

        # Check the run, both retries and the fourth invariant up to idle
        counts = self.check_twin_run(domain, label)
        dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge)
        dplan.retry_edges = [edge for edge in taken if edge is not None]
        report = await self.finish_domain(dplan, label)
        sticky = await self.regs.read(regs.STICKY)
        self.expect(sticky & regs.STICKY_HANDSHAKE_TIMEOUT and sticky & regs.STICKY_DONE,
                    f"{label}: STICKY {sticky:#x} after the run, expected bit 5 and done")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

        # Expect D back through its own reset and equal to the twin
        resets = responder.reset_domains
        self.expect(resets[-1:] == [1 << domain],
                    f"{label}: the reset controller reset domains {resets[-1:]}, expected "
                    f"{1 << domain:#x}")
        await self.twin_settled(f"{label}, after the exit")
        self.progress(f"{label}: retries taken at edges {taken}, idle at {report.idle_edge}, "
                      f"twin differences {counts}")

    async def expect_request_held(self, request, label, what):
        await wait_cycles(8)
        self.expect(not self.env.cut["rst_req"].changes(edge_time(request + 1)),
                    f"{label}: rst_req changed after {what}")
        self.progress(f"{label}: {what} ignored, edge {current_cycle()}")

    async def expect_timeout(self, domain, request, label):
        """Wait out the handshake timeout from the request at edge request and check the
        stopped, isolated domain."""
        cut = self.env.cut
        await wait_cycles(HANDSHAKE_LIMIT + 8 - (current_cycle() - request))
        sticky = await self.regs.read(regs.STICKY)
        self.expect(sticky & regs.STICKY_HANDSHAKE_TIMEOUT and not sticky & regs.STICKY_DONE,
                    f"{label}: STICKY {sticky:#x} after the handshake timeout")
        status = await self.regs.read(regs.STATUS)
        state = (status >> 8) & 0xF
        self.expect(status & regs.STATUS_BUSY and status & STATUS_SCOPE and state == 7,
                    f"{label}: STATUS {status:#x}, expected busy, scope 1 and state 7 (request)")
        self.expect(cut.pulses(domain, request, current_cycle()) == [],
                    f"{label}: cut_clk[{domain}] pulsed while waiting for rst_ack")
        self.expect(bit(cut["cut_iso"].value, domain) == 1
                    and bit(cut["cut_domain_test"].value, domain) == 1,
                    f"{label}: domain {domain} left isolation or test mode without rst_ack")

    async def answer_after_fall(self, responder):
        """Answer the request that the retry raises again, not the one that timed out."""
        await FallingEdge(cocotb.top.rst_req)
        responder.answer()

    async def bridge_retry(self, request, label):
        """The ABORT key through the bridge; returns the edge K at which the register file
        took it, from the fall of rst_req at K + 1 between Update-DR and the end of the
        access."""
        holder = {}

        def note(first, bits):
            holder["update"] = self.driver.clock.time_of(first + len(bits) - 1)

        retry = await self.bridge_write(regs.CTRL, regs.ABORT_KEY, bound=BOUND_EDGES,
                                        on_start=note, label="retry ABORT")
        self.expect(retry.status == STATUS_DONE,
                    f"{label}: the retry through the bridge ended {retry.status_name}")
        update_edge = holder["update"] // CLOCK_PERIOD_PS
        end_edge = (holder["update"] + BOUND_EDGES * self.driver.clock.period_ps) \
            // CLOCK_PERIOD_PS + 1
        falls = [t // CLOCK_PERIOD_PS for t, _, new in
                 self.env.cut["rst_req"].changes(edge_time(request + 1)) if not new]
        taken = falls[0] - 1 if falls else None
        self.expect(taken is not None and update_edge < taken < end_edge,
                    f"{label}: rst_req fell at {falls[:1]}, the bridge access ran from "
                    f"Update-DR at edge {update_edge} to edge {end_edge}")
        self.progress(f"{label}: taken at edge {taken}, Update-DR at edge {update_edge}")
        return taken


# Abort, timeout and resets


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainAbortTest(DomainBase):
    """ABORT key in a capture window and the run timeout, each leaving through the exit of D."""

    def setup(self, domain, **fields):
        sessions = [self.domain_session(domain, patterns=4, checkpoint=2,
                                        pulse_count=[3] * 8, pulse_start=[1] * 8)]
        run = self.domain_run(domain, sessions, se_pre=6, se_post=6,
                              irq_en=regs.STICKY_DONE | regs.STICKY_ABORTED, **fields)
        self.with_goldens(run, self.padded(sessions))
        return run, sessions

    async def scenario(self):
        await self.abort_in_capture(0)
        await self.timeout(self.params["NUM_DOMAINS"] - 1)

    async def first_shift(self, domain, start_edge):
        log = self.env.cut["cut_domain_test"]
        await self.env.cut.wait_for("cut_domain_test", lambda value: bit(value, domain), 2000)
        on_edge = rises_of(log, domain, start_edge)[0]
        deadline = current_cycle() + 2000
        while True:
            pulses = self.env.cut.pulses(domain, on_edge + 1, current_cycle())
            if pulses:
                return pulses[0]
            if current_cycle() > deadline:
                raise AssertionError(f"cut_clk[{domain}] never pulsed after test entry")
            await wait_cycles(4)

    async def abort_in_capture(self, domain):
        label = f"ABORT in a capture window of a run of domain {domain}"
        run, sessions = self.setup(domain)
        start_edge = await self.start_domain(domain, run, sessions, label)
        anchor = await self.first_shift(domain, start_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        capture = anchor + load_timeline.period + load_timeline.capture_slot(2)
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=capture - 2)
        region, load, margin = locate(transfer.complete_edge, anchor, load_timeline,
                                      sessions[0].patterns)
        self.expect(region == "window", f"{label}: ABORT landed in {region} of load {load}")
        result = self.model.run(run, self.padded(sessions), self.cut_model,
                                abort=(0, load, "key"))
        await self.wait_domain_idle(domain, self.run_cycles(run, self.padded(sessions)), label)
        self.check_twin_run(domain, label)
        dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge,
                                 abort=(0, load, True))
        await self.finish_domain(dplan, label)
        await self.twin_settled(f"{label}, after the exit")
        self.progress(f"{label}: accepted at edge {transfer.complete_edge}, load {load}")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

    async def timeout(self, domain):
        label = f"timeout of a run of domain {domain}"
        run, sessions = self.setup(domain, timeout=1)
        run.irq_en = regs.STICKY_TIMEOUT
        start_edge = await self.start_domain(domain, run, sessions, label)
        anchor = await self.first_shift(domain, start_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        expiry = start_edge + 1024 * run.timeout
        region, load, margin = locate(expiry, anchor, load_timeline, sessions[0].patterns)
        self.expect(margin >= 4, f"{label}: the timeout lands {margin} cycles from a boundary")
        result = self.model.run(run, self.padded(sessions), self.cut_model,
                                abort=(0, load, "timeout"))
        await self.wait_domain_idle(domain, self.run_cycles(run, self.padded(sessions)), label)
        self.check_twin_run(domain, label)
        dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge,
                                 abort=(0, load, region == "window"))
        await self.finish_domain(dplan, label)
        await self.twin_settled(f"{label}, after the exit")
        self.progress(f"{label}: expired at edge {expiry} in {region} of load {load}")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainColdResetTest(DomainBase):
    """rst_n in the middle of a run of D, and an APB access in the first cycle after the
    end of each reset: rst_n, and the reset handshake of D."""

    async def scenario(self):
        domain = 1 % self.params["NUM_DOMAINS"]
        label = f"rst_n in a run of domain {domain}"
        sessions = [self.domain_session(domain, patterns=4)]
        run = self.domain_run(domain, sessions, irq_en=regs.STICKY_MASK)
        self.with_goldens(run, self.padded(sessions))
        start_edge = await self.start_domain(domain, run, sessions, label)
        await self.env.cut.wait_for("cut_se", lambda value: bit(value, domain), 2000)
        await wait_cycles(self.tables["DOMAIN_CHAIN_LEN"][domain] + 37)

        # Pull rst_n as part of a cold reset of every domain
        counts = self.twin_counts()
        self.expect(not any(c for d, c in enumerate(counts) if d != domain),
                    f"{label}: twin differences {counts} before rst_n")
        reset_edge, release = await self.cold_reset(label)
        dplan = DomainPlan(domain, self.plan(run, self.padded(sessions), None, start_edge,
                                             released=False), reset_edge=reset_edge)
        for message in self.domain_checker.check(dplan, reset_edge).errors:
            self.fail(f"{label}: {message}")

        # Read in the first cycle that the block accepts after rst_n
        await self.regs.read(regs.STICKY, at_edge=release + 2)
        await self.regs.read(regs.STATUS)
        self.progress(f"{label}: reset at edge {reset_edge}, first access at edge {release + 2}")

        await self.twin_settled(f"{label}, after the cold reset")

        # Access in the first cycle after the reset handshake of D ends
        other = (domain + 1) % self.params["NUM_DOMAINS"]
        sessions = [self.domain_session(other, patterns=2)]
        run = self.domain_run(other, sessions, irq_en=regs.STICKY_DONE)
        self.with_goldens(run, self.padded(sessions))
        result = self.model.run(run, self.padded(sessions), self.cut_model)
        start_edge = await self.start_domain(other, run, sessions, "run before the first access")
        await self.env.cut.wait_for("rst_ack", lambda value: value == 1,
                                    self.run_cycles(run, self.padded(sessions)))
        await self.env.cut.wait_for("rst_ack", lambda value: value == 0, 400)
        drops = [t for t, _, new in self.env.cut["rst_ack"].changes(edge_time(start_edge))
                 if not new]
        drop = drops[-1] // CLOCK_PERIOD_PS
        idle = timeline.synchronized_edge(drop + 1)
        self.mirror.apply_run(result)
        self.env.scoreboard.mode = "idle"
        write = await self.regs.write(regs.TIMEOUT, 0x00A5A5A5, at_edge=idle)
        self.expect(not write.pslverr, f"TIMEOUT write set up at the idle edge {idle} refused")
        await self.regs.read(regs.TIMEOUT)
        self.check_twin_run(other, "run before the first access")
        dplan = self.domain_plan(other, run, self.padded(sessions), result, start_edge)
        report = self.domain_checker.check(dplan, current_cycle())
        for message in report.errors:
            self.fail(f"run before the first access: {message}")
        self.expect(report.idle_edge == idle, f"idle at {report.idle_edge}, the first access "
                                              f"was set up at {idle}")
        await self.read_results()
        self.progress(f"access set up at the idle edge {idle} after rst_ack fell at {drop}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainTapResetTest(DomainBase, JtagTest):
    """A TAP reset in the middle of a load of a TAP-started run of D."""

    async def jtag_scenario(self):
        domain = self.params["NUM_DOMAINS"] - 1
        label = f"TAP reset of a TAP-started run of domain {domain}"
        sessions = [self.domain_session(domain, patterns=4, checkpoint=2)]
        run = self.domain_run(domain, sessions, irq_en=regs.STICKY_DONE | regs.STICKY_ABORTED)
        self.with_goldens(run, self.padded(sessions))
        await self.program(run, self.padded(sessions))
        self.twin_enable(self.all_domains())
        start_edge = await self.bridge_start()

        # Reset the TAP in the middle of a load of D
        await self.env.cut.wait_for("cut_domain_test", lambda value: bit(value, domain), 2000)
        on_edge = rises_of(self.env.cut["cut_domain_test"], domain, 0)[-1]
        await wait_cycles(8)
        anchor = self.env.cut.pulses(domain, on_edge + 1, current_cycle())[0]
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        load, target = self.mid_shift(anchor, load_timeline, sessions[0].patterns,
                                      current_cycle() + 40)
        await wait_until(edge_time(target) + 5300)
        await self.driver.assert_trst()
        reset_edge = current_cycle()
        await self.driver.idle(4)
        await self.driver.release_trst()
        self.expect_shift(label, reset_edge, anchor, load_timeline, sessions[0].patterns, load)

        # Take the START edge from rst_domains, because the bridge gives only a bound
        scope = [t // CLOCK_PERIOD_PS for t, _, new in self.env.cut["rst_domains"].changes(
            0, edge_time(start_edge)) if new == 1 << domain]
        if scope:
            start_edge = scope[-1]

        # Expect the abort at the end of that load and the exit of D
        result = self.model.run(run, self.padded(sessions), self.cut_model, abort=(0, load, "tap"))
        await self.wait_domain_idle(domain, self.run_cycles(run, self.padded(sessions)), label)
        self.check_twin_run(domain, label)
        dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge,
                                 abort=(0, load, False))
        report = self.domain_checker.check(dplan, current_cycle())
        for message in report.errors:
            self.fail(f"{label}: {message}")
        self.mirror.apply_run(result)
        self.env.scoreboard.mode = "idle"
        info = await self.regs.read(regs.ERROR_INFO)
        self.expect((info >> 12) & 3 == regs.ABORT_TAP_RESET,
                    f"{label}: ERROR_INFO {info:#x}, expected abort source 2")
        await self.twin_settled(f"{label}, after the exit")
        self.progress(f"{label}: TAP reset at edge {reset_edge} in load {load}, idle at "
                      f"{report.idle_edge}")


# Aborts that meet the check and the entry


class EntryBase(DomainBase):
    """Runs of D with a long lead-in, all on the same seeds, each ended in its check or its
    entry. E is taken from a run that goes to its end."""

    def build_phase(self):
        super().build_phase()
        self.fixed_seeds = self.random_seeds()

    def setup(self, domain):
        sessions = [self.domain_session(domain, patterns=2, pulse_count=[2] * 8,
                                        pulse_start=[1] * 8)]
        run = self.domain_run(domain, sessions, seeds=list(self.fixed_seeds), se_pre=6,
                              se_post=6, irq_en=regs.STICKY_DONE | regs.STICKY_ABORTED)
        self.with_goldens(run, self.padded(sessions))
        return run, sessions

    def scope_edge(self, domain, after_edge):
        """Edge at which rst_domains named D alone, the START edge of a run of D."""
        changes = [t // CLOCK_PERIOD_PS for t, _, new in
                   self.env.cut["rst_domains"].changes(edge_time(after_edge))
                   if new == 1 << domain]
        return changes[0] if changes else None

    async def reference(self, domain):
        """Run D to its end and return E - R, from the START edge R to the isolate edge E, and
        the edge of D's first shift pulse after E."""
        _, sessions = self.setup(domain)
        label = f"reference run of domain {domain}"
        _, _, report = await self.run_domain(domain, sessions, label, se_pre=6, se_post=6,
                                             seeds=list(self.fixed_seeds),
                                             irq_en=regs.STICKY_DONE | regs.STICKY_ABORTED)
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        start = self.scope_edge(domain, report.isolate_edge - 200)
        offset = report.isolate_edge - start
        first_shift = report.anchors[0] - report.isolate_edge if report.anchors else None
        self.progress(f"{label}: START edge {start}, isolate at START + {offset}, first shift "
                      f"pulse at E + {first_shift}")
        return offset, first_shift

    def outcome(self, taken_first, taken_last, entry_edge):
        """Outcome that the specification gives for an abort that acts as an ABORT key taken
        at an edge from taken_first to taken_last: "check" up to E - 3 and "entry" from
        E - 2 on.

        An APB or bridge key is taken at one known edge, so its outcome is exactly "check"
        or "entry". "either" is left only for a TAP reset whose range of edges, given by
        its synchronizer, straddles E - 3 and E - 2.
        """
        first = timeline.check_abort_outcome(taken_first, entry_edge)
        last = timeline.check_abort_outcome(taken_last, entry_edge)
        return first if first == last else "either"

    async def check_aborted(self, domain, run, sessions, start_edge, entry_edge, expected,
                            source, label):
        """Check a run that an abort ended in its check or its entry and return which."""
        cut = self.env.cut
        entered = bool(rises_of(cut["cut_iso"], domain, start_edge))
        outcome = "entry" if entered else "check"
        self.expect(expected in ("either", outcome),
                    f"{label}: the abort ended the run in its {outcome}, the specification "
                    f"gives the {expected}")
        if entered:
            result = self.model.run(run, self.padded(sessions), self.cut_model,
                                    abort=(0, -1, source))
            self.check_twin_run(domain, label, expect_domain_differs=False)
            dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge,
                                     abort=(0, -1, False))
            report = self.domain_checker.check(dplan, current_cycle())
            isolate = report.isolate_edge
            self.expect(isolate == entry_edge,
                        f"{label}: cut_iso[{domain}] rose at {isolate}, expected {entry_edge}")
        else:
            result = self.model.abort_during_check(source)
            self.check_twin_run(domain, label, expect_domain_differs=False)
            dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge,
                                     entered=False)
            report = self.domain_checker.check(dplan, current_cycle())
        await self.check_results(dplan.plan, report, label)
        info = regs.decode_error_info(await self.regs.read(regs.ERROR_INFO))
        self.expect(info["code"] == 0 and info["abort_source"] == ABORT_SOURCES[source],
                    f"{label}: ERROR_INFO {info}, expected abort source "
                    f"{ABORT_SOURCES[source]} and no code")
        await self.check_mission(domain, label)
        return outcome, report

    async def check_mission(self, domain, label, cycles=8):
        """Idle outputs and every domain clock running, then every domain equal to the twin."""
        dut = cocotb.top
        for name in ("cut_iso", "cut_domain_test", "rst_req", "cut_se", "cut_test_mode"):
            value = read_value(getattr(dut, name))
            self.expect(value == 0, f"{label}: {name} is {value:#x} after the run")
        self.expect(read_value(dut.rst_domains) == self.all_domains(),
                    f"{label}: rst_domains is {read_value(dut.rst_domains):#x} after the run")
        now_edge = current_cycle()
        await wait_cycles(cycles)
        for d in range(self.params["NUM_DOMAINS"]):
            pulses = self.env.cut.pulses(d, now_edge + 1, now_edge + cycles)
            self.expect(pulses == list(range(now_edge + 1, now_edge + cycles + 1)),
                        f"{label}: cut_clk[{d}] pulsed at {pulses} after the run")
        await self.twin_settled(f"{label}, after the run")

    def check_entry_steps(self, domain, entry_edge, last_edge, label):
        """The entry steps up to last_edge at their edges and none after."""
        cut = self.env.cut
        steps = timeline.domain_entry_edges(entry_edge)
        start = entry_edge - 40
        for name, log, step in (("cut_iso", cut["cut_iso"], "isolate"),
                                ("cut_domain_test", cut["cut_domain_test"], "test_mode"),
                                ("cut_se", cut["cut_se"], "scan_on")):
            rises = rises_of(log, domain, start, last_edge)
            expected = [steps[step]] if steps[step] <= last_edge else []
            self.expect(rises == expected, f"{label}: {name}[{domain}] rose at {rises} up to "
                                           f"edge {last_edge}, expected {expected}")
        pulses = self.env.cut.pulses(domain, start, last_edge)
        expected = list(range(start, min(steps["close"], last_edge) + 1))
        self.expect(pulses == expected,
                    f"{label}: cut_clk[{domain}] pulsed up to {pulses[-1:]} with gaps "
                    f"{sorted(set(expected) - set(pulses))[:4]}, expected every edge up to "
                    f"{expected[-1:]} and none after")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class EntryAbortTest(EntryBase):
    """The ABORT key taken at each edge of the configuration check and of the entry of a run
    of D, and rst_n after each entry step."""

    async def scenario(self):
        domain = self.params["NUM_DOMAINS"] - 1
        offset, first_shift = await self.reference(domain)
        self.key_edges = await self.access_edges()
        self.expect(first_shift is not None and first_shift > 4 + 8,
                    f"the first shift pulse at E + {first_shift} leaves no lead-in for the "
                    "aborts of the entry")
        seen = {}
        gap = 0
        while True:
            run, sessions = self.setup(domain)
            start_edge, taken = await self.start_with_abort(domain, run, sessions, gap)
            start = self.scope_edge(domain, start_edge - 4)
            entry_edge = start + offset
            label = f"ABORT taken at START + {taken - start} (E + {taken - entry_edge})"
            await self.wait_domain_idle(domain, 2000, label)
            expected = self.outcome(taken, taken, entry_edge)
            outcome, _ = await self.check_aborted(domain, run, sessions, start_edge, entry_edge,
                                                  expected, "key", label)
            seen.setdefault(taken - start, outcome)
            self.progress(f"{label}: expected {expected}, ended in the {outcome}")
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
            gap += 1
            if taken >= entry_edge + 4:
                break
        missing = sorted(set(range(min(seen), offset + 5)) - set(seen))
        self.expect(not missing, f"no ABORT was taken at START + {missing}")
        self.progress(f"ABORT taken at START + {min(seen)} to {max(seen)}: "
                      f"{sum(1 for o in seen.values() if o == 'check')} ended in the check")

        # Pull rst_n in the check and after each entry step
        for step in (-3, 0, 1, 2, 3, 4):
            await self.reset_at(domain, offset, step)

    async def start_with_abort(self, domain, run, sessions, gap):
        """START and then the ABORT key, gap edges after the START completes (back to back
        at 0). Returns START's completing edge and the edge at which the key was taken."""
        await self.program(run, self.padded(sessions))
        self.twin_enable(0)
        await wait_cycles(2)
        self.twin_enable(self.all_domains())
        first = current_cycle() + 2
        start = ApbItem(write=True, addr=regs.CTRL, data=regs.START_KEY, at_edge=first)
        abort = ApbItem(write=True, addr=regs.CTRL, data=regs.ABORT_KEY)
        items = [start]
        if gap == 0:
            start.follow = [abort]
        else:
            abort.at_edge = first + self.key_edges + gap
            items.append(abort)
        await ApbAccessSeq("keys", items).start(self.regs.sequencer)
        self.env.scoreboard.mode = "busy"
        self.mirror.running = True
        self.expect(start.transfer.complete_edge == first + self.key_edges,
                    f"START set up at edge {first} completed at {start.transfer.complete_edge}")
        self.expect(not start.transfer.pslverr and not abort.transfer.pslverr,
                    "START or ABORT got PSLVERR")
        return start.transfer.complete_edge, abort.transfer.complete_edge - 1

    async def reset_at(self, domain, offset, step):
        """rst_n just after edge E + step of a run of D."""
        run, sessions = self.setup(domain)
        name = {-3: "in the check", 0: "after isolate", 1: "between isolate and close",
                2: "after close", 3: "after test mode", 4: "after scan on"}[step]
        label = f"rst_n {name} (E + {step})"
        await self.start_domain(domain, run, sessions, label)
        start = await self.env.cut.wait_for("rst_domains", lambda value: value == 1 << domain,
                                            20)
        entry_edge = start + offset
        await wait_until(edge_time(entry_edge + step) + HALF_PERIOD_PS)
        counts = self.twin_counts()
        self.expect(not any(c for d, c in enumerate(counts) if d != domain),
                    f"{label}: twin differences {counts} before rst_n")
        reset_edge, release = await self.cold_reset(label)
        self.expect(reset_edge == entry_edge + step,
                    f"{label}: rst_n fell after edge {reset_edge}, planned {entry_edge + step}")
        self.check_entry_steps(domain, entry_edge, reset_edge, label)
        report = DomainReport()
        self.domain_checker.check_others(domain, report, start, reset_edge)
        self.domain_checker.check_invariants(report, start, reset_edge + 1)
        for message in report.errors:
            self.fail(f"{label}: {message}")

        # Read in the first cycle that the block accepts after rst_n
        status = await self.regs.read(regs.STATUS, at_edge=release + 2)
        self.expect(not status & (regs.STATUS_BUSY | STATUS_SCOPE),
                    f"{label}: STATUS {status:#x} after rst_n")
        await self.twin_settled(f"{label}, after the cold reset")
        self.progress(f"{label}: START edge {start}, E {entry_edge}, reset after edge "
                      f"{reset_edge}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class EntryTapResetTest(EntryBase, JtagTest):
    """A TAP reset of a TAP-started run of D at each edge of the check and of the entry."""

    async def jtag_scenario(self):
        domain = self.params["NUM_DOMAINS"] - 1
        offset, _ = await self.reference(domain)
        outcomes = {}
        for delay in range(0, offset + 6):
            run, sessions = self.setup(domain)
            run.irq_en = regs.STICKY_DONE | regs.STICKY_ABORTED
            await self.program(run, self.padded(sessions))
            await self.port.ensure_open(0)
            self.twin_enable(0)
            await wait_cycles(2)
            self.twin_enable(self.all_domains())
            holder = {}
            resetter = cocotb.start_soon(self.reset_after_start(domain, delay, holder))
            self.mirror.running = True
            self.env.scoreboard.mode = "busy"
            await self.port.scan(requests={0: Request(True, regs.CTRL // 4, regs.START_KEY)})
            await resetter
            self.port.tap_reset()
            start, asserted = holder["start"], holder["asserted"]
            entry_edge = start + offset
            label = f"TAP reset after START + {asserted - start} (E + {asserted - entry_edge})"
            await self.driver.idle(4)
            await self.driver.release_trst()
            await self.wait_domain_idle(domain, 2000, label)

            # Expect the outcome of a key taken two or three edges after trst_n falls
            expected = self.outcome(*timeline.tap_reset_key_edges(asserted), entry_edge)
            self.mirror.IDLE_STATUS_MASK = RegisterMirror.IDLE_STATUS_MASK & ~regs.STATUS_FROM_TAP
            try:
                outcome, _ = await self.check_aborted(domain, run, sessions, start, entry_edge,
                                                      expected, "tap", label)
            finally:
                del self.mirror.IDLE_STATUS_MASK
            outcomes[asserted - start] = outcome
            self.progress(f"{label}: expected {expected}, ended in the {outcome}")
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        self.expect("check" in outcomes.values() and "entry" in outcomes.values(),
                    f"the TAP resets ended the runs in {sorted(set(outcomes.values()))} only")

    async def reset_after_start(self, domain, delay, holder):
        """Pull trst_n delay edges after the START edge of a run of D."""
        start = await self.env.cut.wait_for("rst_domains", lambda value: value == 1 << domain,
                                            4000)
        holder["start"] = start
        await wait_cycles(delay)
        holder["asserted"] = current_cycle()
        cocotb.top.trst_n.value = 0
        self.driver.enter_reset()


# Sequencer states in STATUS


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainStatusTest(DomainBase):
    """STATUS read back to back through the entry and the exit of runs of D, each read
    checked against the step edges that the ports show."""

    READS = 24

    async def scenario(self):
        responder = self.env.reset_controller
        responder.prompt_range = (6, 6)
        checked = {2: 0, 7: 0, 8: 0}
        for domain in self.domains_with_chains()[-2:]:
            for phase in range(3):
                label = f"STATUS in a run of domain {domain}, phase {phase}"
                counts = await self.status_run(domain, phase, label)
                for state, count in counts.items():
                    checked[state] += count
        responder.prompt_range = (2, 12)
        for state, count in checked.items():
            self.expect(count > 0, f"no read was checked against state {state} "
                                   f"({regs.SEQ_STATES[state]})")
        self.progress(f"reads checked per state {checked}")

    async def burst(self, first_edge):
        """Back-to-back STATUS reads from first_edge; returns their transfers."""
        head = ApbItem(write=False, addr=regs.STATUS, at_edge=first_edge,
                       follow=[ApbItem(write=False, addr=regs.STATUS)
                               for _ in range(self.READS - 1)])
        await ApbAccessSeq("status", [head]).start(self.regs.sequencer)
        return [item.transfer for item in [head] + head.follow]

    async def status_run(self, domain, phase, label):
        cut = self.env.cut
        sessions = [self.domain_session(domain, patterns=2)]
        run = self.domain_run(domain, sessions, irq_en=regs.STICKY_DONE)
        self.with_goldens(run, self.padded(sessions))
        result = self.model.run(run, self.padded(sessions), self.cut_model)
        start_edge = await self.start_domain(domain, run, sessions, label)
        entry_reads = await self.burst(start_edge + 1 + phase)
        await cut.wait_for("rst_req", lambda value: value == 1,
                           self.run_cycles(run, self.padded(sessions)))
        exit_reads = await self.burst(current_cycle() + 2 + phase)
        await self.wait_domain_idle(domain, 800, label)
        self.check_twin_run(domain, label)
        dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge)
        report = await self.finish_domain(dplan, label)
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        await self.twin_settled(f"{label}, after the exit")
        if None in (report.isolate_edge, report.stop_edge, report.release_edge,
                    report.idle_edge):
            self.fail(f"{label}: the run did not show every step")
            return {}
        return self.check_reads(domain, entry_reads + exit_reads, report, label)

    def expected_state(self, edge, report):
        """State that the specification gives after an edge, or None where it gives none."""
        entry = report.isolate_edge
        release = report.release_edge
        if entry <= edge <= entry + timeline.SETTLE_CYCLES:
            return 2
        if report.stop_edge + 1 <= edge < release:
            return 7
        if release <= edge <= release + timeline.RELEASE_CYCLES:
            return 8
        if edge >= report.idle_edge:
            return 0
        return None

    def check_reads(self, domain, transfers, report, label):
        """A read completing at edge c returns STATUS as it stood after edge c - 2 or c - 1.
        Each field is checked where both give the same value."""
        logs = self.env.cut.logs
        counts = {2: 0, 7: 0, 8: 0}
        busy_from = self.scope_edge_of(domain, report)
        for transfer in transfers:
            edges = (transfer.complete_edge - 2, transfer.complete_edge - 1)
            status = transfer.prdata
            state = (status >> 8) & 0xF
            where = f"{label}: STATUS {status:#06x} read at edge {transfer.complete_edge}"
            states = {self.expected_state(edge, report) for edge in edges}
            if len(states) == 1 and None not in states:
                expected = states.pop()
                self.expect(state == expected, f"{where}, state {state}, expected {expected} "
                                               f"({regs.SEQ_STATES[expected]})")
                if expected in counts:
                    counts[expected] += 1
            busy = {busy_from <= edge < report.idle_edge for edge in edges}
            if len(busy) == 1:
                running = busy.pop()
                scope = STATUS_SCOPE | domain << STATUS_DOMAIN_LSB if running else 0
                self.expect(bool(status & regs.STATUS_BUSY) == running
                            and status & (STATUS_SCOPE | 7 << STATUS_DOMAIN_LSB) == scope,
                            f"{where}, expected busy {int(running)} and scope bits {scope:#x}")
            tests = {bool(logs["cut_domain_test"].after_edge(edge)) for edge in edges}
            if len(tests) == 1:
                self.expect(bool(status & regs.STATUS_TEST_MODE) == tests.pop(),
                            f"{where}, bit 1 differs from cut_domain_test")
            requests = {bool(logs["rst_req"].after_edge(edge)) for edge in edges}
            if len(requests) == 1:
                self.expect(bool(status & regs.STATUS_RST_REQ) == requests.pop(),
                            f"{where}, bit 3 differs from rst_req")
        self.progress(f"{label}: isolate {report.isolate_edge}, stop {report.stop_edge}, "
                      f"release {report.release_edge}, idle {report.idle_edge}, reads checked "
                      f"per state {counts}")
        return counts

    def scope_edge_of(self, domain, report):
        changes = [t // CLOCK_PERIOD_PS for t, _, new in self.env.cut["rst_domains"].changes(
            edge_time(report.isolate_edge - 200), edge_time(report.isolate_edge))
            if new == 1 << domain]
        return changes[-1]


# Refusals and bus traffic


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainRefusalTest(DomainBase):
    """Every START refusal of a run of one domain leaves the chip untouched."""

    def cases(self):
        """(label, D, session fields, code) of each refusal, the code as the specification
        orders the checks."""
        count = self.params["NUM_DOMAINS"]
        cases = [
            ("D at NUM_DOMAINS", count, [{}], 25),
            ("D at 7", 7, [{}], 25),
            ("top-up session", 0, [dict(mode=regs.MODE_TOPUP)], 26),
            ("re-run session", 0, [{}, dict(mode=regs.MODE_RERUN)], 26),
            ("memory session", 0, [dict(mode=regs.MODE_MEMORY, mem_set=1)], 26),
            ("empty domain set", 0, [dict(domains=0)], 27),
            ("top-up session on two domains", 0, [dict(mode=regs.MODE_TOPUP, domains=0b11)], 26),
            ("another domain", 0, [{}, dict(domains=0b10)], 27),
            ("two domains", 0, [dict(domains=0b11)], 27),
        ]
        foreign_ctrl = self.foreign_point("TP_CTRL_DOMAIN", 0)
        foreign_obs = self.foreign_point("TP_OBS_DOMAIN", 0)
        if foreign_ctrl is not None:
            cases.append(("control point of another domain", 0,
                          [dict(tp_ctrl=1 << foreign_ctrl)], 28))
            cases.append(("two domains and a foreign point", 0,
                          [dict(domains=0b11, tp_ctrl=1 << foreign_ctrl)], 27))
        if foreign_obs is not None:
            cases.append(("observe point of another domain", 0,
                          [{}, dict(tp_obs=1 << foreign_obs)], 28))
        return cases

    def run_model(self, run, sessions):
        return self.model.run(run, sessions, self.cut_model)

    def foreign_point(self, table, domain):
        return next((i for i, d in enumerate(self.tables[table]) if d != domain), None)

    async def scenario(self):
        codes = set()
        for label, domain, session_fields, code, *run_fields in self.cases():
            sessions = [self.domain_session(domain % self.params["NUM_DOMAINS"], **changes)
                        for changes in session_fields]
            sessions = self.padded(sessions)
            run = self.domain_run(domain, sessions[:len(session_fields)],
                                  irq_en=regs.STICKY_CONFIG_ERROR, **dict(*run_fields))
            result = self.run_model(run, sessions)
            self.expect(result.error_code == code,
                        f"{label}: the model gives code {result.error_code}, expected {code}")
            codes.add(result.error_code)
            await self.program(run, sessions)
            self.twin_enable(self.all_domains())
            start_edge = await self.start()
            await self.wait_idle(400)
            end_edge = current_cycle()
            report = self.domain_checker.check(
                self.domain_plan(domain, run, sessions, result, start_edge, entered=False),
                end_edge)
            for message in report.errors:
                self.fail(f"{label}: {message}")
            counts = self.twin_counts()
            self.expect(not any(counts), f"{label}: twin differences {counts}")
            self.twin_enable(0)

            # Bound the check time through irq, which follows one cycle later
            rises = rises_of(self.env.cut["irq"], 0, start_edge)
            limit = config_check.check_cycles(run, sessions) + 1
            self.expect(rises and rises[0] - start_edge <= limit,
                        f"{label}: irq rose at {rises[:1]}, START at {start_edge}, limit {limit}")
            self.mirror.apply_run(result, config_error=True)
            self.env.scoreboard.mode = "idle"
            info = await self.regs.read(regs.ERROR_INFO)
            status = await self.regs.read(regs.STATUS)
            self.expect(not status & (STATUS_SCOPE | 7 << STATUS_DOMAIN_LSB),
                        f"{label}: STATUS {status:#x} shows a scope after the refusal")
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
            self.progress(f"{label}: code {result.error_code} in session "
                          f"{result.error_session}, ERROR_INFO {info:#x}")
        missing = set(SCOPE_CODES) - codes
        self.expect(not missing, f"codes {sorted(missing)} were never raised")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainTrafficTest(DomainBase):
    """APB reads and refused writes all through a run of D, which then ends unchanged."""

    async def scenario(self):
        domain = 0
        label = f"APB traffic in a run of domain {domain}"
        sessions = [self.domain_session(domain, patterns=3, checkpoint=1)]
        run = self.domain_run(domain, sessions, irq_en=regs.STICKY_DONE)
        self.with_goldens(run, self.padded(sessions))
        result = self.model.run(run, self.padded(sessions), self.cut_model)
        start_edge = await self.start_domain(domain, run, sessions, label)
        mapped = self.mapped_addresses_cached()
        reads = writes = 0
        while True:
            status = await self.regs.access(False, regs.STATUS)
            if not status.prdata & regs.STATUS_BUSY:
                break
            for _ in range(8):
                if rises_of(self.env.cut["rst_req"], 0, start_edge):
                    break
                if self.rng.random() < 0.5:
                    transfer = await self.regs.access(False, self.rng.choice(mapped))
                    self.expect(not transfer.pslverr, f"{label}: {transfer.describe()} got PSLVERR")
                    reads += 1
                    continue
                addr, data, strobe = self.refused_write(mapped)
                transfer = await self.regs.access(True, addr, data, strb=strobe)
                self.expect(transfer.pslverr, f"{label}: {transfer.describe()} was accepted")
                writes += 1
        self.check_twin_run(domain, label)
        dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge)
        await self.finish_domain(dplan, label)
        self.progress(f"{label}: {reads} reads answered and {writes} writes refused")

    def refused_write(self, mapped):
        choice = self.rng.random()
        if choice < 0.2:
            data, strobe = self.rng.choice([
                (regs.START_KEY, 0xF), (regs.ABORT_KEY, self.rng.choice([0x7, 0xB, 0xD, 0xE])),
                (regs.ABORT_KEY ^ (1 << self.rng.randrange(32)), 0xF)])
            return regs.CTRL, data, strobe
        if choice < 0.4:
            return regs.RUN_CFG, self.rng.getrandbits(32), 0xF
        if choice < 0.5:
            return regs.STICKY, 0xFFFFFFFF, 0xF
        addr = self.rng.choice([a for a in mapped if a != regs.CTRL])
        return addr, self.rng.getrandbits(32), self.rng.randrange(1, 16)


# Stream mode


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainStreamTest(DomainBase):
    """A run of D in pin mode, then in stream mode with the node off and on, each with the
    same results. The entry follows Stream run timing two edges later than a whole-chip
    stream run, which an ABORT key at T0 - 3 ends in its check and one at T0 - 2 after its
    entry."""

    TIMEOUT = 64

    async def scenario(self):
        cocotb.top.ssn_data_in.value = 0
        domain = self.params["NUM_DOMAINS"] - 1
        self.fixed_seeds = self.random_seeds()
        chip_entry, chip_first = await self.whole_chip_stream()
        await self.stream_check_aborts(chip_entry)

        # Run D in pin mode for the reference results
        sessions = [self.domain_session(domain, patterns=3, checkpoint=1)]
        label = f"run of domain {domain} in pin mode"
        run, pin_result, pin_report = await self.run_domain(
            domain, sessions, label, seeds=list(self.fixed_seeds), timeout=self.TIMEOUT,
            irq_en=regs.STICKY_DONE)
        pin_signature = await self.last_signature()
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

        # Run D in stream mode with the node off and on
        for config in (StreamConfig(source=1),
                       StreamConfig(source=1, node_enable=1, receive=1, transmit=1)):
            label = (f"run of domain {domain} in stream mode, node "
                     f"{'on' if config.node_enable else 'off'}")
            result = stream.stream_run(self.model, run, self.padded(sessions), self.cut_model,
                                       config)
            self.expect([r.last_signature for r in result.records]
                        == [r.last_signature for r in pin_result.records]
                        and result.sticky == pin_result.sticky,
                        f"{label}: the model's results differ from pin mode")
            await self.set_stream(config, label)
            start_edge = await self.start_domain(domain, run, sessions, label)
            run_timeline = stream.StreamRunTimeline(run, self.padded(sessions), self.params,
                                                    config)
            reads = await self.wait_domain_idle(domain, self.run_cycles(run, self.padded(
                sessions)) + run_timeline.entry(), label)
            self.expect(reads > 0, f"{label}: STATUS never showed the run busy")
            self.check_twin_run(domain, label)
            dplan = self.domain_plan(domain, run, self.padded(sessions), result, start_edge)
            dplan.isolate_edge = start_edge + run_timeline.entry()
            dplan.first_shift_edge = start_edge + run_timeline.first_pulses()[0]
            self.expect(run_timeline.entry() == chip_entry and run_timeline.first_pulses()[0]
                        == chip_first + timeline.SETTLE_CYCLES,
                        f"{label}: the model puts E at START + {run_timeline.entry()} and the "
                        f"first shift pulse at START + {run_timeline.first_pulses()[0]}, the "
                        f"whole-chip stream run entered at START + {chip_entry} and shifted "
                        f"from START + {chip_first}")
            report = await self.finish_domain(dplan, label)
            signature = await self.last_signature()
            self.expect(signature == pin_signature,
                        f"{label}: LAST_SIG {signature:#x}, {pin_signature:#x} in pin mode")
            self.expect(report.periods == pin_report.periods,
                        f"{label}: pattern periods {report.periods}, in pin mode "
                        f"{pin_report.periods}")
            for address in (regs.STREAM_RX_COUNT, regs.STREAM_TX_COUNT):
                count = await self.regs.read(address)
                self.expect(count == 0, f"{label}: {address:#x} reads {count} after a BIST run")
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
            await self.twin_settled(f"{label}, after the exit")
            self.progress(f"{label}: isolate at START + {report.isolate_edge - start_edge}, "
                          f"first shift pulse at START + {report.anchors[0] - start_edge}, "
                          f"signature {signature:#x} as in pin mode")
        await self.set_stream(StreamConfig(), "back to pin mode")

    async def set_stream(self, config, label):
        """Disable the node, write the configuration and check the node's state."""
        await self.regs.write(regs.STREAM_CTRL, 0)
        await self.regs.write_all(regs.stream_writes(config))
        await wait_cycles(48)

        # The node is never synced here, so it shows on but never in step
        expected = regs.STREAM_NODE_ON if config.node_enable else 0
        self.mirror.known[regs.STREAM_STATUS] = expected
        status = await self.regs.read(regs.STREAM_STATUS)
        self.expect(status == expected, f"{label}: STREAM_STATUS {status:#x}, expected "
                                        f"{expected:#x}")

    async def last_signature(self):
        low = await self.regs.read(regs.result_address(0, regs.LAST_SIG_LO))
        high = await self.regs.read(regs.result_address(0, regs.LAST_SIG_HI))
        return low | high << 32

    async def stream_check_aborts(self, entry):
        """ABORT keys taken at T0 - 3 and T0 - 2 of a whole-chip stream run that passed its
        check, the first ending the run without test entry and the second after it."""
        key_edges = await self.access_edges()
        config = StreamConfig(source=1)
        for step in (-3, -2):
            label = f"whole-chip stream run, ABORT taken at T0 {step}"
            sessions = [self.session(patterns=2)]
            run = Globals(sessions=1, seeds=list(self.fixed_seeds), timeout=self.TIMEOUT,
                          irq_en=regs.STICKY_DONE, static_mask=self.static_mask())
            self.with_goldens(run, self.padded(sessions))
            await self.set_stream(config, label)
            await self.program(run, self.padded(sessions))
            start_edge = await self.start()
            close_edge = start_edge + entry
            taken = await self.abort_taken_at(close_edge + step, key_edges, label)
            await self.wait_idle(self.run_cycles(run, self.padded(sessions)) + entry)
            await wait_cycles(2)

            # Compare where the run ended with the edge rule of the check, E being T0
            expected = timeline.check_abort_outcome(taken, close_edge)
            rises = rises_of(self.env.cut["cut_test_mode"], 0, start_edge)
            observed = "entry" if rises else "check"
            self.expect(observed == expected, f"{label}: the run ended in its {observed}, "
                                              f"the specification gives its {expected}")
            pulses = self.env.cut.pulses(0, start_edge, close_edge + 2)
            missing = [e for e in range(start_edge, close_edge + 3) if e not in pulses]
            if expected == "check":
                result = self.model.abort_during_check("key")
                self.expect(not missing, f"{label}: cut_clk[0] missed the mission pulses at "
                                         f"{missing[:4]}")
            else:
                result = stream.stream_run(self.model, run, self.padded(sessions),
                                           self.cut_model, config, abort=(0, -1, "key"))
                self.expect(missing[:1] == [close_edge + 1] and rises[:1] == [close_edge + 1],
                            f"{label}: the last mission pulse before {missing[:1]} and test "
                            f"mode at {rises[:1]}, expected the gates closed at T0 = "
                            f"{close_edge}")

            # Read the results back against the model's
            self.mirror.apply_run(result, config_error=expected == "check")
            self.env.scoreboard.mode = "idle"
            await self.read_results()
            info = regs.decode_error_info(await self.regs.read(regs.ERROR_INFO))
            self.expect(info["code"] == 0 and info["abort_source"] == ABORT_SOURCES["key"],
                        f"{label}: ERROR_INFO {info}, expected the key as abort source")
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
            self.progress(f"{label} (edge {taken}, T0 {close_edge}): ended in the {observed}")
        await self.set_stream(StreamConfig(), "back to pin mode")

    async def whole_chip_stream(self):
        """A whole-chip BIST run in stream mode with the node off. Returns its entry edge
        (every gate enable falls) and its first shift pulse, both from START."""
        label = "whole-chip run in stream mode"
        config = StreamConfig(source=1)
        sessions = [self.session(patterns=2)]
        run = Globals(sessions=1, seeds=list(self.fixed_seeds), timeout=self.TIMEOUT,
                      irq_en=regs.STICKY_DONE, static_mask=self.static_mask())
        self.with_goldens(run, self.padded(sessions))
        result = stream.stream_run(self.model, run, self.padded(sessions), self.cut_model,
                                   config)
        run_timeline = stream.StreamRunTimeline(run, self.padded(sessions), self.params, config)
        await self.set_stream(config, label)
        await self.program(run, self.padded(sessions))
        start_edge = await self.start()
        await self.wait_idle(self.run_cycles(run, self.padded(sessions)) + run_timeline.entry())
        cut = self.env.cut
        mode_rises = rises_of(cut["cut_test_mode"], 0, start_edge)
        pulses = cut.pulses(0, start_edge, mode_rises[0] + 400) if mode_rises else []
        closed = [edge for edge in pulses if edge + 1 not in pulses]
        entry = closed[0] - start_edge if closed else None
        later = [edge for edge in pulses if closed and edge > closed[0] + 1]
        first = later[0] - start_edge if later else None
        self.expect(entry == run_timeline.entry(),
                    f"{label}: gates closed at START + {entry}, Stream run timing gives "
                    f"T0 = START + {run_timeline.entry()}")
        self.expect(first == run_timeline.first_pulses()[0],
                    f"{label}: first shift pulse at START + {first}, Stream run timing gives "
                    f"START + {run_timeline.first_pulses()[0]}")
        self.mirror.apply_run(result)
        self.env.scoreboard.mode = "idle"
        await self.read_results()
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        await self.set_stream(StreamConfig(), "back to pin mode")
        self.progress(f"{label}: gates closed at START + {entry}, first shift pulse at START + "
                      f"{first}")
        return entry, first


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainStreamRefusalTest(DomainRefusalTest):
    """The START refusals of a run of one domain in stream mode, with the node off, and the
    order of codes 25 and 19."""

    STREAM = StreamConfig(source=1)

    def cases(self):
        cases = [case + ({"timeout": 64},) for case in super().cases()]
        count = self.params["NUM_DOMAINS"]
        cases += [("D at NUM_DOMAINS and TIMEOUT zero", count, [{}], 25, {"timeout": 0}),
                  ("TIMEOUT zero", 0, [{}], 19, {"timeout": 0})]
        return cases

    def run_model(self, run, sessions):
        return stream.stream_run(self.model, run, sessions, self.cut_model, self.STREAM)

    async def program(self, run, sessions):
        await super().program(run, sessions)
        await self.regs.write_all(regs.stream_writes(self.STREAM))


# Pattern period of every domain


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainPeriodTest(DomainBase):
    """One run per domain, each pattern period L_D * DIV + WN and within 4 shift periods of
    the domain's own longest chain."""

    def cases(self):
        return [(domain, div_sel) for domain in self.domains_with_chains() for div_sel in (0, 1)]

    async def scenario(self):
        for domain, div_sel in self.cases():
            sessions = [self.domain_session(domain, patterns=3)]
            label = f"run of domain {domain} at DIV {regs.DIV_VALUES[div_sel]}"
            run, result, report = await self.run_domain(domain, sessions, label,
                                                        div_sel=div_sel, irq_en=regs.STICKY_DONE)
            load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
            length = self.tables["DOMAIN_CHAIN_LEN"][domain]
            div = load_timeline.div
            self.expect(load_timeline.length == length,
                        f"{label}: the model loads {load_timeline.length} slices, "
                        f"DOMAIN_CHAIN_LEN gives {length}")
            expected = length * div + load_timeline.window
            self.expect(report.periods.get(0) == [expected],
                        f"{label}: pattern periods {report.periods.get(0)}, expected "
                        f"[{expected}]")
            if load_timeline.window <= 4 * div:
                self.expect(expected <= (length + 4) * div,
                            f"{label}: period {expected} is over (L_D + 4) x DIV")

            # Compare the last signature with the model's
            record = result.records[0]
            low = await self.regs.read(regs.result_address(0, regs.LAST_SIG_LO))
            high = await self.regs.read(regs.result_address(0, regs.LAST_SIG_HI))
            self.expect(low | high << 32 == record.last_signature and not record.fail,
                        f"{label}: LAST_SIG {low | high << 32:#x}, model "
                        f"{record.last_signature:#x}, model fail {record.fail}")
            self.progress(f"{label}: L_D {length}, period {report.periods.get(0)}, signature "
                          f"{record.last_signature:#x}")
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainLengthTest(DomainPeriodTest):
    """Runs of domains of unequal L_D on the large build's sizes, one domain of each length,
    with the signatures and records read back against the model."""

    def cases(self):
        lengths = self.tables["DOMAIN_CHAIN_LEN"]
        domains = self.domains_with_chains()
        picked = sorted({lengths[domain]: domain for domain in domains}.values())
        shortest = min(picked, key=lambda domain: lengths[domain])
        return [(domain, 0) for domain in picked] + [(shortest, 2)]


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DomainLargeRunTest(DomainPeriodTest):
    """Runs of two domains on the large build, whose every L_D is 1024."""

    def cases(self):
        return [(3, 0), (6, 0)]
