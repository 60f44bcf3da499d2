"""Clock controller and timing engine test"""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from dv.common.runner import REPO_ROOT, run_cocotb
from dv.units.occ.occ_timeline import (
    CAPTURE_SLOTS,
    MAX_PULSES,
    MODE_BIST,
    MODE_TOPUP,
    STROBES,
    SessionConfig,
    StopPlan,
    build_timeline,
)

CLOCK_PERIOD_PS = 16000
QUARTER_PS = CLOCK_PERIOD_PS // 4
LEAD_LIMIT = 32
RANDOM_SESSIONS = 40


class OccBench:
    """Plays the sequencer and records every output, cycle by cycle"""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.num_domains = len(dut.cut_clk)
        self.chain_length = int(cocotb.plusargs["max_chain_len"])
        self.domain_lengths = [int(v) for v in cocotb.plusargs["domain_chain_len"].split(",")]
        self.scope = None
        self.scope_at = {}
        self.cycle = -1
        self.edge_cycle = {}
        self.records = {}
        self.gates_open_at = {}
        self.scan_on_at = {}
        self.reset_cycles = set()
        self.reset_edges = set()
        self.rises = {domain: [] for domain in range(self.num_domains)}
        self.falls = {domain: [] for domain in range(self.num_domains)}
        self.sessions = []
        self.gates_open = 1
        self.scan_on = 0
        self.sess_start = 0
        self.plan = None
        self.plan_end = None
        self.pending_fields = None

    # Start the clock and leave the initial reset
    async def start(self):
        dut = self.dut

        # Give rst_n a falling edge before the first clock edge
        # Every variable starts from a random value, and a reset that starts low acts only
        # at the next clock edge, where the bound checkers would sample random state.
        dut.clk.value = 0
        dut.rst_n.value = 1
        self.drive_idle_fields()
        dut.seq_sess_start.value = 0
        dut.seq_stop.value = 0
        dut.seq_scan_on.value = 0
        dut.seq_gates_open.value = 1
        self.drive_scope()
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.rst_n.value = 0
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.tb_clocks_on.value = 1
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self.watch_gated_clocks())
        for _ in range(3):
            await RisingEdge(dut.clk)
        await Timer(QUARTER_PS, unit="ps")
        dut.rst_n.value = 1

    # Drive the run scope as the sequencer does: a run of D leaves every other domain running
    def drive_scope(self):
        dut = self.dut
        everyone = (1 << self.num_domains) - 1
        dut.seq_scope.value = int(self.scope is not None)
        dut.seq_scope_domain.value = 0 if self.scope is None else self.scope
        dut.seq_domain_run.value = everyone if self.scope is None else 1 << self.scope

    def load_length(self, scope):
        return self.chain_length if scope is None else self.domain_lengths[scope]

    def drive_idle_fields(self):
        dut = self.dut
        dut.seq_div_sel.value = 0
        dut.seq_se_pre.value = 1
        dut.seq_se_post.value = 1
        dut.seq_nslot.value = 1
        dut.seq_window.value = 3
        dut.seq_domains.value = 1
        dut.seq_pulse_count.value = 0
        dut.seq_pulse_start.value = 0
        dut.seq_mode.value = MODE_BIST
        dut.seq_init.value = 0

    def drive_fields(self, config):
        dut = self.dut
        dut.seq_div_sel.value = config.div_sel
        dut.seq_se_pre.value = config.se_pre
        dut.seq_se_post.value = config.se_post
        dut.seq_nslot.value = config.nslot
        dut.seq_window.value = config.window
        dut.seq_domains.value = config.domain_mask
        dut.seq_pulse_count.value = config.pulse_count_field
        dut.seq_pulse_start.value = config.pulse_start_field
        dut.seq_mode.value = config.mode
        dut.seq_init.value = config.init

    # Record the time of every change of the gated clocks
    async def watch_gated_clocks(self):
        previous = int(self.dut.cut_clk.value)
        while True:
            await self.dut.cut_clk.value_change
            now = get_sim_time("ps")
            value = int(self.dut.cut_clk.value)
            for domain in range(self.num_domains):
                bit = 1 << domain
                if value & bit and not previous & bit:
                    self.rises[domain].append(now)
                elif previous & bit and not value & bit:
                    self.falls[domain].append(now)
            previous = value

    # Advance one cycle, drive the inputs for it and sample the outputs
    async def tick(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        self.edge_cycle[get_sim_time("ps")] = self.cycle
        if self.pending_fields is not None:
            self.drive_fields(self.pending_fields)
            self.pending_fields = None
        stop = 0
        if self.plan is not None and (self.plan_end is None or self.cycle <= self.plan_end):
            stop = int(self.plan.level(self.cycle))
        dut.seq_stop.value = stop
        dut.seq_sess_start.value = self.sess_start
        dut.seq_gates_open.value = self.gates_open
        dut.seq_scan_on.value = self.scan_on
        self.drive_scope()
        self.gates_open_at[self.cycle] = self.gates_open
        self.scan_on_at[self.cycle] = self.scan_on
        self.scope_at[self.cycle] = self.scope
        await ReadOnly()
        record = {name: int(getattr(dut, name).value) for name in STROBES}
        record["shift_slice_index"] = int(dut.shift_slice_index.value)
        record["shift_capture_slot"] = int(dut.shift_capture_slot.value)
        record["cut_se"] = int(dut.cut_se.value)
        self.records[self.cycle] = record
        return record

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    # Close the gates, then raise scan enable, one step per cycle
    async def enter_test(self):
        self.gates_open = 0
        await self.tick()
        await self.tick()
        self.scan_on = 1
        await self.tick()
        await self.idle(2)

    # Drop scan enable, then open the gates again
    async def exit_test(self):
        self.scan_on = 0
        await self.tick()
        await self.idle(2)
        self.gates_open = 1
        await self.idle(4)

    # Run one session and keep its expected timeline
    async def run_session(self, config, plan, setup_cycles=1, reset_after=None):
        self.log.info("session %d: %s", len(self.sessions), config.describe())
        self.pending_fields = config
        await self.idle(setup_cycles)
        start_cycle = self.cycle + 1
        self.plan = plan
        self.plan_end = None
        plan.resolve("start", 0, start_cycle)
        self.sess_start = 1
        await self.tick()
        self.sess_start = 0

        # Wait for the lead-in W0 strobe
        record = self.records[self.cycle]
        while not record["shift_lead_w0"]:
            assert self.cycle - start_cycle < LEAD_LIMIT, "no lead-in W0 strobe after seq_sess_start"
            record = await self.tick()
        timeline = build_timeline(
            config, self.load_length(self.scope), self.num_domains, start_cycle, self.cycle, plan
        )
        timeline.scope = self.scope
        self.plan_end = timeline.done_cycle
        early_events = [
            cycle
            for name in ("shift_topup_clear", "shift_topup_inject", "chan_strobe")
            for cycle in timeline.strobes[name]
            if cycle <= start_cycle
        ]
        assert not early_events, f"INIT strobes {sorted(early_events)} not after seq_sess_start"
        self.sessions.append((start_cycle, timeline))

        # Reset in the middle of the session
        if reset_after is not None:
            await self.idle(reset_after)
            timeline.cut_at = self.cycle
            await self.reset_pulse(4)
            return timeline

        # Run to shift_done and a little past it
        while self.cycle < timeline.done_cycle + 2:
            await self.tick()
        self.log.info(
            "session %d: %s, %d loads, shift_done at cycle %d",
            len(self.sessions) - 1,
            timeline.ending,
            len(timeline.load_first_edges),
            timeline.done_cycle,
        )
        self.plan = None
        return timeline

    # Reset in the middle of a cycle and release it later, also mid-cycle
    async def reset_pulse(self, cycles):
        dut = self.dut
        asserted = self.cycle
        await Timer(QUARTER_PS, unit="ps")
        dut.rst_n.value = 0
        await ReadOnly()
        assert int(dut.cut_se.value) == 0, "cut_se not cleared at once by rst_n"
        for name in STROBES:
            assert int(getattr(dut, name).value) == 0, f"{name} not cleared at once by rst_n"
        self.plan = None
        self.gates_open = 1
        self.scan_on = 0
        self.scope = None
        await self.idle(cycles)
        released = self.cycle
        await Timer(QUARTER_PS, unit="ps")
        dut.rst_n.value = 1
        self.reset_cycles.update(range(asserted + 1, released + 1))
        self.reset_edges.update(range(asserted + 1, released + 2))
        self.log.info("rst_n low from cycle %d to cycle %d", asserted, released)

    # Compare every recorded cycle and gated clock edge with the timelines
    def check(self):
        expected = {name: set() for name in STROBES}
        slice_index = {}
        capture_slot = {}
        se_low = {domain: set() for domain in range(self.num_domains)}
        pulses = {domain: set() for domain in range(self.num_domains)}
        for _, timeline in self.sessions:
            cut_at = getattr(timeline, "cut_at", None)

            def keep(cycle, limit=cut_at):
                return limit is None or cycle <= limit

            for name in STROBES:
                expected[name].update(c for c in timeline.strobes[name] if keep(c))
            slice_index.update(timeline.slice_index)
            capture_slot.update(timeline.capture_slot)
            for domain in range(self.num_domains):
                se_low[domain].update(c for c in timeline.se_low[domain] if keep(c))
                pulses[domain].update(e for e in timeline.pulses[domain] if keep(e))

        # Outputs, cycle by cycle
        mismatches = []
        for cycle in sorted(self.records):
            if cycle - 1 not in self.scan_on_at:
                continue
            record = self.records[cycle]
            in_reset = cycle in self.reset_cycles
            for name in STROBES:
                want = int(cycle in expected[name] and not in_reset)
                if record[name] != want:
                    mismatches.append(f"cycle {cycle}: {name} is {record[name]}, expected {want}")
            if record["shift_slice"] and cycle in slice_index:
                if record["shift_slice_index"] != slice_index[cycle]:
                    mismatches.append(
                        f"cycle {cycle}: slice index {record['shift_slice_index']}, "
                        f"expected {slice_index[cycle]}"
                    )
            if record["shift_capture_valid"] and cycle in capture_slot:
                if record["shift_capture_slot"] != capture_slot[cycle]:
                    mismatches.append(
                        f"cycle {cycle}: capture slot {record['shift_capture_slot']}, "
                        f"expected {capture_slot[cycle]}"
                    )
            scan_enable = 0
            scope = self.scope_at[cycle - 1]
            if self.scan_on_at[cycle - 1] and not in_reset:
                for domain in range(self.num_domains):
                    if cycle not in se_low[domain] and scope in (None, domain):
                        scan_enable |= 1 << domain
            if record["cut_se"] != scan_enable:
                mismatches.append(
                    f"cycle {cycle}: cut_se {record['cut_se']:#x}, expected {scan_enable:#x}"
                )

        # Gated clock edges
        first_edge = min(self.records) + 2
        last_edge = max(self.records)
        for domain in range(self.num_domains):
            observed = set()
            for rise in self.rises[domain]:
                if rise not in self.edge_cycle:
                    if rise > min(self.edge_cycle) and rise < max(self.edge_cycle):
                        mismatches.append(f"cut_clk[{domain}] rose at {rise} ps, off a clk edge")
                    continue
                observed.add(self.edge_cycle[rise])
            for edge in range(first_edge, last_edge + 1):
                scope = self.scope_at.get(edge - 2)
                want = (
                    self.gates_open_at.get(edge - 2, 0) == 1
                    or (scope is not None and scope != domain)
                    or edge in pulses[domain]
                    or edge in self.reset_edges
                )
                if (edge in observed) != want:
                    state = "pulse" if edge in observed else "no pulse"
                    mismatches.append(f"edge {edge}: cut_clk[{domain}] {state}, expected the other")

            # Every pulse is high for half a period
            falls = iter(self.falls[domain])
            fall = next(falls, None)
            for rise in self.rises[domain]:
                while fall is not None and fall <= rise:
                    fall = next(falls, None)
                if fall is not None and fall - rise != CLOCK_PERIOD_PS // 2:
                    mismatches.append(f"cut_clk[{domain}] pulse at {rise} ps is {fall - rise} ps wide")

        for line in mismatches[:40]:
            self.log.error(line)
        assert not mismatches, f"{len(mismatches)} mismatches against the timeline"
        self.measure()

    # Measure pattern periods and launch-to-capture intervals from the observed edges
    def measure(self):
        edge_time = {cycle: time for time, cycle in self.edge_cycle.items()}
        periods = 0
        intervals = 0
        for _, timeline in self.sessions:
            config = timeline.config
            if getattr(timeline, "cut_at", None) is not None:
                continue
            scope = timeline.scope
            target = (self.load_length(scope) * config.div + config.window) * CLOCK_PERIOD_PS
            rises = self.rises[0 if scope is None else scope]
            firsts = [edge_time[edge] for edge in timeline.load_first_edges]
            for first, second in zip(firsts, firsts[1:]):
                assert first in rises and second in rises
                assert second - first == target, (
                    f"pattern period {second - first} ps, L*DIV+WN is {target} ps"
                )
                periods += 1
            for _, last_edge, next_edge in timeline.windows:
                low = edge_time[last_edge]
                high = edge_time.get(next_edge, float("inf"))
                for domain in range(self.num_domains):
                    if scope not in (None, domain):
                        continue
                    captures = [t for t in self.rises[domain] if low < t < high]
                    want = config.counts[domain] if domain in config.domains else 0
                    assert len(captures) == want, (
                        f"domain {domain}: {len(captures)} capture pulses, expected {want}"
                    )
                    for launch, capture in zip(captures, captures[1:]):
                        assert capture - launch == CLOCK_PERIOD_PS, (
                            f"domain {domain}: launch to capture {capture - launch} ps"
                        )
                        intervals += 1
        self.log.info(
            "measured %d pattern periods equal to L*DIV+WN and %d launch-to-capture "
            "intervals of one clk period",
            periods,
            intervals,
        )


def program(num_domains, pulses):
    """Counts and starts for every domain from {domain: (start, count)}"""
    counts = [1] * num_domains
    starts = [0] * num_domains
    for domain, (start, count) in pulses.items():
        counts[domain] = count
        starts[domain] = start
    return tuple(counts), tuple(starts)


def make_config(num_domains, div_sel, se_pre, se_post, pulses, mode=MODE_BIST, init=0, left_out=()):
    pulses = {domain % num_domains: value for domain, value in pulses.items()}
    counts, starts = program(num_domains, pulses)
    domains = tuple(sorted(set(pulses) - set(left_out))) or (0,)
    return SessionConfig(div_sel, se_pre, se_post, domains, counts, starts, mode, init)


def random_config(rng, num_domains):
    div_sel = rng.randrange(3)
    se_pre = rng.choice([1, 1, 2, 3, rng.randint(1, 15)])
    se_post = rng.choice([1, 1, 2, 4, rng.randint(1, 15)])
    counts = tuple(rng.randint(1, MAX_PULSES) for _ in range(num_domains))
    starts = tuple(rng.randint(0, CAPTURE_SLOTS - count) for count in counts)
    if rng.random() < 0.5:
        starts = tuple(rng.randint(0, 3) for _ in range(num_domains))
    domains = tuple(d for d in range(num_domains) if rng.random() < 0.7)
    if not domains:
        domains = (rng.randrange(num_domains),)
    mode = MODE_TOPUP if rng.random() < 0.35 else MODE_BIST
    init = rng.randint(1, 64) if mode == MODE_TOPUP else 0
    return SessionConfig(div_sel, se_pre, se_post, domains, counts, starts, mode, init)


def random_plan(rng):
    loads = rng.randint(1, 3)
    plan = StopPlan(holds=[("load_start", loads - 1, 1)])
    choice = rng.randrange(6)
    target = rng.randrange(loads)
    if choice == 1:
        plan.holds.append(("point1", target, rng.choice([-2, -1, 0, 1])))
    elif choice == 2:
        plan.holds.append(("point2", target, rng.choice([-1, 0, 1])))
    elif choice == 3:
        plan.pulses.append(("point1", target, rng.choice([-1, 0, 1])))
    elif choice == 4:
        plan.pulses.append(("point2", target - 1, rng.choice([-1, 0, 1])))
    elif choice == 5 and rng.random() < 0.3:
        plan.holds.append(("start", 0, 1))
    return plan


def end_after(loads):
    """The sequencer's normal end: seq_stop from the cycle after the last load starts"""
    return StopPlan(holds=[("load_start", loads - 1, 1)])


async def run_all(bench, sessions):
    await bench.enter_test()
    for config, plan, setup in sessions:
        await bench.run_session(config, plan, setup)
        await bench.idle(2)
    await bench.exit_test()
    bench.check()


@cocotb.test()
async def mission_and_gates(dut):
    bench = OccBench(dut)
    await bench.start()
    nd = bench.num_domains

    # Mission mode, then test mode, a session, and back
    await bench.idle(6)
    await bench.enter_test()
    config = make_config(nd, 0, 1, 1, {0: (0, 2), 1: (1, 2), 2: (2, 2)})
    await bench.run_session(config, end_after(2))
    await bench.exit_test()

    # Gates closing and opening with no session
    await bench.idle(3)
    for hold in (1, 2, 5):
        bench.gates_open = 0
        await bench.idle(hold)
        bench.gates_open = 1
        await bench.idle(3)

    # Reset in the middle of a load
    await bench.enter_test()
    config = make_config(nd, 1, 2, 2, {0: (1, 3), 1: (0, 1)})
    await bench.run_session(config, end_after(3), reset_after=config.window + 5)

    # Start a session in the first cycle after the reset
    bench.gates_open = 0
    bench.scan_on = 1
    await bench.run_session(config, end_after(1), setup_cycles=0)
    await bench.exit_test()
    bench.check()


@cocotb.test()
async def directed_sessions(dut):
    bench = OccBench(dut)
    await bench.start()
    nd = bench.num_domains
    sessions = []
    for div_sel in range(3):
        # Three domains of two pulses in slots 0 to 3
        reference = make_config(nd, div_sel, 1, 1, {0: (0, 2), 1: (1, 2), 2: (2, 2)})
        if div_sel == 0 and nd >= 3:
            assert reference.window == 6
        sessions.append((reference, end_after(3), 1))

        # Settling times, pulse counts and start orders
        sessions.append((make_config(nd, div_sel, 3, 5, {0: (0, 4), 1: (4, 1)}), end_after(2), 0))
        sessions.append((make_config(nd, div_sel, 1, 7, {0: (9, 1), 1: (5, 2), 2: (0, 3)}), end_after(2), 2))
        reverse = {d: (2 * (nd - 1 - d), 2) for d in range(nd)}
        sessions.append((make_config(nd, div_sel, 2, 1, reverse), end_after(2), 1))
        overlap = {d: (1, 1 + d % MAX_PULSES) for d in range(nd)}
        sessions.append((make_config(nd, div_sel, 1, 2, overlap), end_after(2), 1))
        disjoint = {d: (2 * d, 2) for d in range(min(nd, 6))}
        sessions.append((make_config(nd, div_sel, 4, 1, disjoint), end_after(2), 1))
        sessions.append((make_config(nd, div_sel, 15, 15, {0: (12, 4), 1: (0, 1)}), end_after(2), 1))

        # One domain left out of a multi-domain capture
        sessions.append(
            (make_config(nd, div_sel, 1, 1, {0: (0, 2), 1: (0, 2), 2: (2, 1)}, left_out=(1,)), end_after(2), 1)
        )

        # Top-up with INIT below and above the capture window
        sessions.append(
            (make_config(nd, div_sel, 1, 1, {0: (0, 2), 1: (2, 2)}, MODE_TOPUP, 3), end_after(2), 1)
        )
        sessions.append(
            (make_config(nd, div_sel, 1, 1, {0: (0, 1)}, MODE_TOPUP, 40), end_after(2), 1)
        )
        sessions.append(
            (make_config(nd, div_sel, 2, 3, {0: (0, 2), 1: (1, 1)}, MODE_TOPUP, 8), end_after(1), 0)
        )
    await run_all(bench, sessions)


@cocotb.test()
async def stop_sampling_points(dut):
    bench = OccBench(dut)
    await bench.start()
    nd = bench.num_domains
    sessions = []
    for div_sel in range(3):
        for mode, init in ((MODE_BIST, 0), (MODE_TOPUP, 9)):
            config = make_config(nd, div_sel, 2, 1, {0: (0, 2), 1: (3, 1)}, mode, init)

            # A one-cycle stop is taken only at the two sample points
            for offset in (-1, 0, 1):
                plan = end_after(3)
                plan.pulses.append(("point1", 0, offset))
                sessions.append((config, plan, 1))
                plan = end_after(3)
                plan.pulses.append(("point2", 0, offset))
                sessions.append((config, plan, 1))

            # Held stops from either side of each point
            for offset in (-2, 0, 1):
                sessions.append((config, StopPlan(holds=[("point1", 1, offset)]), 1))
            for offset in (-1, 0, 1):
                sessions.append((config, StopPlan(holds=[("point2", 0, offset)]), 1))

            # Stop during the lead-in
            sessions.append((config, StopPlan(holds=[("start", 0, 1)]), 1))
            plan = end_after(2)
            plan.pulses.append(("point2", -1, 0))
            sessions.append((config, plan, 1))
    await run_all(bench, sessions)


@cocotb.test()
async def random_sessions(dut):
    bench = OccBench(dut)
    await bench.start()
    rng = random.Random(20 + bench.num_domains + 100 * bench.chain_length)
    sessions = []
    for _ in range(RANDOM_SESSIONS):
        sessions.append((random_config(rng, bench.num_domains), random_plan(rng), rng.randint(0, 3)))
    await run_all(bench, sessions)


@cocotb.test()
async def domain_runs(dut):
    bench = OccBench(dut)
    await bench.start()
    nd = bench.num_domains
    rng = random.Random(70 + nd + 100 * bench.chain_length)
    await bench.idle(4)
    for domain in range(nd):
        bench.log.info("run of domain %d, %d shift periods per load", domain,
                       bench.domain_lengths[domain])

        # The scope rises at START, before the gates close, and falls after they open
        bench.scope = domain
        await bench.idle(2)
        sessions = []
        for div_sel in range(3):
            own = make_config(nd, div_sel, 1 + div_sel, 1, {domain: (div_sel, 2 + div_sel % 3)})
            sessions.append((own, end_after(2), 1))
        config = make_config(nd, rng.randrange(3), 2, 3, {domain: (rng.randint(0, 4), 4)})
        sessions.append((config, StopPlan(holds=[("point1", 0, 0)]), 0))
        sessions.append((config, StopPlan(holds=[("point2", 0, -1)]), 1))
        await bench.enter_test()
        for config, plan, setup in sessions:
            await bench.run_session(config, plan, setup)
            await bench.idle(2)
        await bench.exit_test()
        bench.scope = None
        await bench.idle(3)

        # A whole-chip session between the runs loads every chain at full length
        await bench.enter_test()
        whole = make_config(nd, 0, 1, 1, {d: (d % 4, 1) for d in range(nd)})
        await bench.run_session(whole, end_after(2))
        await bench.idle(2)
        await bench.exit_test()

    # Reset in the middle of a run of the last domain, then a whole-chip session
    bench.scope = nd - 1
    await bench.idle(1)
    await bench.enter_test()
    config = make_config(nd, 1, 1, 1, {nd - 1: (0, 2)})
    await bench.run_session(config, end_after(3), reset_after=config.window + 7)
    bench.gates_open = 0
    bench.scan_on = 1
    await bench.run_session(make_config(nd, 0, 1, 1, {0: (0, 1)}), end_after(1), setup_cycles=0)
    await bench.exit_test()
    bench.check()


def domain_lengths(num_domains, chain_length):
    """Unequal L_d between 2 and MAX_CHAIN_LEN, with domain 0 at full length."""
    return [chain_length] + [2 + (3 * d) % (chain_length - 1) for d in range(1, num_domains)]


@pytest.mark.parametrize(
    ("num_domains", "chain_length"),
    [(1, 2), (3, 16), (8, 5)],
)
def test_bdf_occ(num_domains, chain_length, **kwargs):
    rtl = REPO_ROOT / "rtl"
    lengths = domain_lengths(num_domains, chain_length)
    packed = sum(length << (13 * domain) for domain, length in enumerate(lengths))
    run_cocotb(
        "tb_occ",
        [
            rtl / "tech" / "bdf_clock_gate.v",
            rtl / "bdf_shift_ctrl.v",
            rtl / "bdf_occ.v",
            rtl / "sva" / "bdf_shift_checker.sv",
            rtl / "sva" / "bdf_occ_checker.sv",
            REPO_ROOT / "dv" / "units" / "occ" / "tb_occ.v",
        ],
        __name__,
        includes=[rtl / "include"],
        parameters={"NUM_DOMAINS": num_domains, "MAX_CHAIN_LEN": chain_length,
                    "DOMAIN_CHAIN_LEN": f"104'h{packed:x}"},
        plusargs=[f"+max_chain_len={chain_length}",
                  f"+domain_chain_len={','.join(str(length) for length in lengths)}"],
        **kwargs,
    )


def test_bdf_occ_second_seed():
    test_bdf_occ(3, 16, verilator_seed=262177594, run_name="second_seed")
