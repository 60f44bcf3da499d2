# Diagnostic re-run tests

import random
from collections import deque

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.model import config_check, regs, timeline
from dv.model.adapters import SweepCutAdapter
from dv.model.cut_sim import SweepCutModel
from dv.model.regs import Globals, Session
from dv.top.jtag_tests import JtagTest
from dv.top.rerun_check import X, RerunChecker, RerunPlan, failing_cells
from dv.top.run_check import RunPlan, SessionPlan
from dv.top.tb_env import (
    HALF_PERIOD_PS,
    SignalLog,
    current_cycle,
    edge_time,
    read_value,
    wait_cycles,
    wait_until,
)
from dv.top.top_tests import SIM_TIMEOUT_MS

RERUN_TIMEOUT_MS = 4 * SIM_TIMEOUT_MS
ONE_PULSE = dict(pulse_count=[1] * 8, pulse_start=[0] * 8)


class RerunTest(JtagTest):
    """Runs on a build whose CUT has a planted stuck cell. The faulty CUT model predicts
    what the block shows, and the fault-free one gives the goldens and the expected
    response."""

    def build_phase(self):
        super().build_phase()
        p, build = self.params, self.build
        self.free_cut = self.cut_model
        faulty = SweepCutModel(p["NUM_CHAINS"], p["MAX_CHAIN_LEN"], p["NUM_DOMAINS"],
                               p["NUM_TP_CTRL"], p["NUM_TP_OBS"], build.cut_unequal,
                               build.cut_x_cell, build.cut_fault_cell, build.cut_fault_value)
        self.cut_model = SweepCutAdapter(faulty)
        if faulty.fault_cell is None:
            self.fault_site = None
        else:
            cell = faulty.fault_cell
            self.fault_site = (int(faulty.cell_chain[cell]), int(faulty.cell_position[cell]))
        self.chan_in_rng = random.Random(0xD1A6)
        self.feeder = None
        self.x_log = None

    async def scenario(self):
        dut = cocotb.top
        self.expect(self.fault_site is not None, f"the {self.build.name} build plants no fault")
        self.chan_out = SignalLog(dut.chan_out)
        cocotb.start_soon(self.chan_out.watch())
        self.checker = RerunChecker(self.env.cut, self.params, self.chan_out)
        if self.build.cut_x_cell:
            self.x_log = SignalLog(dut.x_src)
            cocotb.start_soon(self.x_log.watch())
        self.progress(f"planted fault: chain {self.fault_site[0]} cell {self.fault_site[1]} "
                      f"stuck at {self.build.cut_fault_value}")
        await super().scenario()

    # Configuration

    @property
    def raw_length(self):
        return timeline.raw_unload_length(self.params)

    def static_mask(self):
        return 1 << (self.params["NUM_CHAINS"] - 1) if self.build.cut_x_cell else 0

    def run_fields(self, **fields):
        values = dict(sessions=1, seeds=self.random_seeds(), static_mask=self.static_mask(),
                      irq_en=regs.STICKY_DONE | regs.STICKY_FAIL | regs.STICKY_ABORTED)
        values.update(fields)
        return Globals(**values)

    def rerun_session(self, target, interval):
        """A re-run session whose own fields other than mode and DIAG hold junk."""
        return Session(mode=regs.MODE_RERUN, diag_session=target, diag_interval=interval,
                       domains=0, patterns=0, reseed=1, checkpoint=5, fill=7,
                       seed_base=63, golden_base=1000, dynamic_masking=1,
                       xslices=[0x1FFF] * 8, tp_ctrl=self.tp_value("NUM_TP_CTRL"),
                       tp_obs=self.tp_value("NUM_TP_OBS"))

    def with_goldens(self, run, sessions):
        """Goldens of the fault-free CUT."""
        run.goldens = self.model.goldens_for(run, sessions, self.free_cut)
        return run

    def chan_in_words(self, run, sessions):
        """Random chan_in words for every raw unload, in the order the run takes them."""
        words = []
        width = self.params["NUM_CHANNELS"]
        for index in range(run.sessions):
            session = sessions[index]
            if session.mode != regs.MODE_RERUN:
                continue
            target = config_check.target_session(sessions, session.diag_session)
            first, end = config_check.rerun_patterns(target, session.diag_interval)
            session.channel_words = [[self.chan_in_rng.getrandbits(width)
                                      for _ in range(self.raw_length)]
                                     for _ in range(end - first)]
            words += [word for unload in session.channel_words for word in unload]
        return words

    def rerun_cycles(self, run, sessions):
        total = 200 + config_check.check_cycles(run, sessions)
        for index in range(run.sessions):
            session = sessions[index]
            if session.mode == regs.MODE_RERUN:
                target = config_check.target_session(sessions, session.diag_session)
                first, end = config_check.rerun_patterns(target, session.diag_interval)
                line = timeline.RerunTimeline.for_rerun(run, target, self.params)
                total += (end - first + 1) * line.period + 64 + \
                    timeline.fast_forward_limit(target, first, self.params["MAX_CHAIN_LEN"])
            else:
                line = timeline.LoadTimeline.for_session(run, session, self.params)
                total += (session.patterns + 2) * line.period + 64
        return total

    def rerun_plan(self, run, sessions, result, start_edge, abort=None, lead_in=None, **flags):
        """Plan of a run; abort is (session, last_load, captured_last) as the block stops."""
        plans = []
        length = self.params["MAX_CHAIN_LEN"]
        for index in range(run.sessions if flags.get("entered", True) else 0):
            session = sessions[index]
            if session.mode == regs.MODE_RERUN:
                target = config_check.target_session(sessions, session.diag_session)
                first, end = config_check.rerun_patterns(target, session.diag_interval)
                limit = None
                if lead_in is not None and index == 0:
                    limit = lead_in + timeline.fast_forward_limit(target, first, length)
                session_plan = RerunPlan(index, target, session, timeline.RerunTimeline.for_rerun(
                    run, target, self.params), end - first, lead_in_limit=limit)
                if abort is not None and abort[0] == index:
                    session_plan.last_load, session_plan.captured_last = abort[1], abort[2]
            else:
                session_plan = SessionPlan(index, session, timeline.LoadTimeline.for_session(
                    run, session, self.params))
                if abort is not None and abort[0] == index:
                    session_plan.last_load, session_plan.last_window = abort[1], abort[2]
            plans.append(session_plan)
            if abort is not None and abort[0] == index:
                break
        return RunPlan(run, plans, result, start_edge, aborted=abort is not None, **flags)

    # Tester channels

    async def feed_chan_in(self, words):
        """Present the next word in each strobe cycle and noise in every other cycle."""
        dut = cocotb.top
        width = self.params["NUM_CHANNELS"]
        queue = deque(words)
        noise = random.Random(0x0DD)
        self.extra_strobes = 0
        while True:
            await RisingEdge(dut.chan_strobe)
            await FallingEdge(dut.clk)
            if queue:
                dut.chan_in.value = queue.popleft()
            else:
                self.extra_strobes += 1
                dut.chan_in.value = noise.getrandbits(width)
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.chan_in.value = noise.getrandbits(width)

    def start_feeder(self, words):
        self.stop_feeder()
        self.feeder = cocotb.start_soon(self.feed_chan_in(words))

    def stop_feeder(self):
        if self.feeder is not None:
            self.feeder.cancel()
            self.feeder = None
        cocotb.top.chan_in.value = 0

    # Runs

    async def original_run(self, run, target, label):
        """Run the target session alone against fault-free goldens and read its first
        failing interval and pattern back from the result record."""
        run.sessions = 1
        sessions = [target]
        self.with_goldens(run, sessions)
        result = self.model.run(run, sessions, self.cut_model)
        record = result.records[0]
        self.expect(record.fail, f"{label}: the model finds no failing interval, so the "
                    "planted fault is not seen by this session")
        await self.program(run, sessions)
        start_edge = await self.start()
        await self.wait_idle(self.rerun_cycles(run, sessions))
        plan = self.rerun_plan(run, sessions, result, start_edge)
        report = await self.finish(plan, label)
        interval = await self.regs.read(regs.result_address(0, regs.FAIL_INTERVAL))
        pattern = await self.regs.read(regs.result_address(0, regs.FAIL_PATTERN))
        self.expect((interval, pattern) == (record.fail_interval, record.fail_pattern),
                    f"{label}: record names interval {interval} and pattern {pattern}, the "
                    f"model {record.fail_interval} and {record.fail_pattern}")
        lead_in = None
        if report.anchors and report.anchors[0] is not None:
            lead_in = report.anchors[0] - report.on_edge
        self.progress(f"{label}: first failing interval {interval}, pattern {pattern}, "
                      f"lead-in {lead_in} cycles")
        return interval, report, lead_in

    async def probe_live(self, label, run, sessions, start_edge, index):
        """Read PATTERN_LIVE and STATUS in the middle of every raw unload of session index."""
        session = sessions[index]
        target = config_check.target_session(sessions, session.diag_session)
        first, end = config_check.rerun_patterns(target, session.diag_interval)
        line = timeline.RerunTimeline.for_rerun(run, target, self.params)
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge, limit_cycles=self.rerun_cycles(run, sessions))
        for k in range(end - first):
            edge = anchor + k * line.period + line.raw_pulse(line.raw_length // 2)
            if edge <= current_cycle() + 8:
                continue
            live = await self.regs.access(False, regs.PATTERN_LIVE, at_edge=edge)
            status = await self.regs.read(regs.STATUS)
            self.expect(live.prdata == first + k,
                        f"{label}: PATTERN_LIVE {live.prdata} in the raw unload of pattern "
                        f"{first + k}")
            expected = regs.STATUS_BUSY | regs.STATUS_TEST_MODE | index << 4
            self.expect(status & 0x73 == expected,
                        f"{label}: STATUS {status:#x} in a raw unload, expected {expected:#x} "
                        "under 0x73")
        return anchor, line

    async def rerun(self, run, sessions, label, via="apb", lead_in=None, probe=True):
        """Run a list that holds re-run sessions and check every raw bit."""
        words = self.chan_in_words(run, sessions)
        result = self.model.run(run, sessions, self.cut_model)
        free = self.model.run(run, sessions, self.free_cut, compare=False)
        await self.program(run, sessions)
        self.start_feeder(words)
        start_edge = await (self.start() if via == "apb" else self.bridge_start())
        self.progress(f"{label}: started over {via.upper()} near edge {start_edge}")
        if probe and sessions[0].mode == regs.MODE_RERUN:
            await self.probe_live(label, run, sessions, start_edge, 0)
        await self.wait_idle(self.rerun_cycles(run, sessions))
        self.stop_feeder()
        plan = self.rerun_plan(run, sessions, result, start_edge, lead_in=lead_in)
        report = await self.finish_run(plan, label, tap_started=via == "tap")
        self.expect(not self.extra_strobes, f"{label}: {self.extra_strobes} strobes beyond "
                    "the raw unloads")
        self.diagnose(label, result, free, report)
        self.check_x_cell(label, run, sessions, result, report)
        return result, report

    def check_x_cell(self, label, run, sessions, result, report):
        """Compare the X cell's raw bits with the model given the x_src values that the
        testbench drove at each capture slot of the re-run."""
        if self.x_log is None:
            return
        sweep = self.cut_model.sweep
        for outcome, anchor in zip(result.sessions, report.anchors):
            session = sessions[outcome.index]
            if session.mode != regs.MODE_RERUN or anchor is None:
                continue
            trace = outcome.trace
            done = len(trace.raw_streams)
            if not (trace.raw_streams == X).any():
                continue
            target = config_check.target_session(sessions, session.diag_session)
            line = timeline.RerunTimeline.for_rerun(run, target, self.params)

            # Sample x_src before every capture slot edge that the timeline gives
            values = [[self.x_log.before_edge(anchor + k * line.period + line.capture_slot(slot))
                       for slot in range(len(trace.slots))] for k in range(done)]
            cut = SweepCutAdapter(sweep, x_src=np.array(values, dtype=np.int64).reshape(
                done, len(trace.slots)))
            known = self.model.simulate_rerun(outcome.index, run, session, sessions, cut,
                                              last_pattern=done - 1).trace.raw_streams

            # Compare the bits that were X before and are known now
            x_bits = (trace.raw_streams == X) & (known != X)
            self.expect(np.array_equal(np.where(x_bits, X, known), trace.raw_streams)
                        and not (known == X).any(),
                        f"{label}: the model with x_src values changes bits other than X, or "
                        "leaves X")
            observed = report.raw_streams[outcome.index][:done]
            wrong = np.argwhere(x_bits & (observed != known))
            for pattern, group, bit in wrong[:4]:
                self.fail(f"{label}: X cell raw bit {bit} of chan_out[{group}] in pattern "
                          f"{trace.first_pattern + pattern}: {observed[pattern, group, bit]}, "
                          f"expected {known[pattern, group, bit]} from x_src")
            self.progress(f"{label}: {int(x_bits.sum())} raw bits of the X cell compared, "
                          f"x_src bit 0 at the capture slots {[v[0] & 1 for v in values]}")

    def diagnose(self, label, result, free, report):
        """Name the failing cells from the observed raw bits against the fault-free response."""
        for outcome in result.sessions:
            if outcome.index not in report.raw_streams:
                continue
            trace = outcome.trace
            observed = report.raw_streams[outcome.index][:len(trace.raw_streams)]
            expected = free.sessions[outcome.index].trace.raw_streams
            cells, others = failing_cells(self.model, observed, expected)
            predicted, _ = failing_cells(self.model, trace.raw_streams, expected)
            self.expect(not others, f"{label}: {others} failing raw bits come from hops or "
                        "chan_in")
            self.expect(set(cells) == set(predicted),
                        f"{label}: failing cells {sorted(cells)[:6]}, the faulty model predicts "
                        f"{sorted(predicted)[:6]}")
            if predicted:
                self.expect(self.fault_site in cells,
                            f"{label}: the planted cell {self.fault_site} is not among the "
                            f"failing cells {sorted(cells)[:6]}")
            self.progress(f"{label}: session {outcome.index} re-ran patterns {trace.patterns}, "
                          f"{report.raw_bits_checked} raw bits checked, failing cells "
                          f"{sorted(cells)[:6]}{' ...' if len(cells) > 6 else ''}")

    def compare_si(self, label, original, replayed, first, end):
        """Expect the re-run's loads to shift the cut_si slices of the original run's loads
        first to end - 1."""
        original = original[first:end]
        self.expect(len(original) == end - first and original == replayed,
                    f"{label}: the re-run's cut_si stream differs from the original "
                    f"run's in loads {first} to {end - 1}")
        self.progress(f"{label}: loads {first} to {end - 1} shift the same cut_si "
                      f"stream in the original run and in the re-run")

    async def diagnose_flow(self, target, label, div_sel=0, via=("apb", "tap")):
        """Fail the target session, then re-run its first failing interval as session 0
        with the target moved to session 1, which is not part of the run."""
        run = self.run_fields(div_sel=div_sel)
        interval, original, lead_in = await self.original_run(run, target,
                                                              f"{label}: BIST session")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        sessions = [self.rerun_session(1, interval), target]
        run.sessions = 1
        first, end = config_check.rerun_patterns(target, interval)
        results = []
        for route in via:
            route_label = f"{label}: re-run over {route}"
            results.append(await self.rerun(run, sessions, route_label, via=route,
                                            lead_in=lead_in))
            self.compare_si(route_label, original.si_slices.get(0, []),
                            results[-1][1].si_slices.get(0, []), first, end)
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        return results


# Diagnosis


@pyuvm.test(timeout_time=RERUN_TIMEOUT_MS, timeout_unit="ms")
class RerunDiagnosisTest(RerunTest):
    """A failing session, its first failing interval re-run over APB and over the TAP, and
    the cut_si stream of each re-run compared with the failing run's."""

    async def jtag_scenario(self):
        target = self.session(patterns=8, reseed=3, checkpoint=2, fill=2, **ONE_PULSE)
        await self.diagnose_flow(target, "diagnosis")


@pyuvm.test(timeout_time=RERUN_TIMEOUT_MS, timeout_unit="ms")
class RerunSweepTest(RerunTest):
    """One failing session and the re-run of its first failing interval."""

    async def jtag_scenario(self):
        patterns = 6
        target = self.session(patterns=patterns, reseed=2, checkpoint=2, fill=1, **ONE_PULSE)
        target.reseed = 2 if self.params["NUM_SEEDS"] >= 3 else 0
        await self.diagnose_flow(target, "sweep", via=("apb",))


# Timing and interval choice


@pyuvm.test(timeout_time=RERUN_TIMEOUT_MS, timeout_unit="ms")
class RerunDivTest(RerunTest):
    """Re-runs after their target in one run, at DIV 2, 4 and 8, of interval 0, of an
    interval that starts on a reseed, of one between reseeds and of the last interval,
    each with its cut_si stream compared with the target's."""

    CASES = [
        # label, DIV select, SE_PRE, SE_POST, target fields, interval
        ("DIV 2, interval on a reseed", 0, 2, 3, dict(patterns=7, reseed=2, checkpoint=2), 1),
        ("DIV 4, last interval between reseeds", 1, 1, 2,
         dict(patterns=7, reseed=4, checkpoint=3, fill=3, pulse_count=[2, 1] + [1] * 6,
              pulse_start=[0, 2] + [0] * 6), 2),
        ("DIV 8, interval 0", 2, 3, 1, dict(patterns=4, reseed=0, checkpoint=1), 0),
    ]

    async def jtag_scenario(self):
        for label, div_sel, se_pre, se_post, fields, interval in self.CASES:
            run = self.run_fields(sessions=2, div_sel=div_sel, se_pre=se_pre, se_post=se_post)
            target = self.session(**fields)
            sessions = [target, self.rerun_session(0, interval)]
            self.with_goldens(run, sessions)
            first, end = config_check.rerun_patterns(target, interval)
            reseed = target.reseed
            on_seed = reseed and first % reseed == 0
            self.progress(f"{label}: patterns {first} to {end - 1}, "
                          f"{'on a reseed' if on_seed or first == 0 else 'between reseeds'}")
            _, report = await self.rerun(run, sessions, label)
            self.compare_si(label, report.si_slices.get(0, []), report.si_slices.get(1, []),
                            first, end)
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)


# Low-toggle hold on slice 0


@pyuvm.test(timeout_time=RERUN_TIMEOUT_MS, timeout_unit="ms")
class RerunFillTest(RerunTest):
    """The re-run's cut_si stream against the original run's, at every hold setting."""

    async def jtag_scenario(self):
        for fill in range(5):
            label = f"fill {regs.FILL_HOLD[fill] or 'off'}"
            run = self.run_fields(sessions=2)
            target = self.session(patterns=6, reseed=3, checkpoint=2, fill=fill)
            sessions = [target, self.rerun_session(0, 2)]
            self.with_goldens(run, sessions)
            _, report = await self.rerun(run, sessions, label)
            first, end = config_check.rerun_patterns(target, 2)
            self.compare_si(label, report.si_slices.get(0, []), report.si_slices.get(1, []),
                            first, end)
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)


# Abort, TAP reset and rst_n


@pyuvm.test(timeout_time=RERUN_TIMEOUT_MS, timeout_unit="ms")
class RerunAbortTest(RerunTest):
    """ABORT in a raw unload, in a load, in a capture window and in the fast-forward, and a
    TAP reset in a TAP-started re-run."""

    async def stop_in_raw_unload(self, label, source):
        run = self.run_fields()
        target = self.session(patterns=6, checkpoint=3)
        sessions = [self.rerun_session(1, 1), target]
        self.with_goldens(run, sessions)
        words = self.chan_in_words(run, sessions)
        result = self.model.run(run, sessions, self.cut_model, abort=(0, 0, source))
        await self.program(run, sessions)
        self.start_feeder(words)
        start_edge = await (self.start() if source == "key" else self.bridge_start())

        # Stop in the middle of the first raw unload
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge, limit_cycles=self.rerun_cycles(run, sessions))
        line = timeline.RerunTimeline.for_rerun(run, target, self.params)
        middle = anchor + line.raw_pulse(line.raw_length // 2)
        if source == "key":
            transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=middle)
            stop_edge = transfer.complete_edge
        else:
            await wait_until(edge_time(middle) + 5300)
            await self.driver.assert_trst()
            stop_edge = current_cycle()
            await self.driver.idle(4)
            await self.driver.release_trst()
        inside = anchor + line.raw_pulse(0) < stop_edge < anchor + line.raw_pulse(line.raw_length - 1)
        self.expect(inside, f"{label}: the stop at edge {stop_edge} missed the raw unload")

        # Expect the raw unload to end and no further load
        await self.wait_idle(self.rerun_cycles(run, sessions))
        self.stop_feeder()
        plan = self.rerun_plan(run, sessions, result, start_edge, abort=(0, 0, True))
        await self.finish_run(plan, label, tap_started=source == "tap")
        info = await self.regs.read(regs.ERROR_INFO)
        want = regs.ABORT_KEY_SOURCE if source == "key" else regs.ABORT_TAP_RESET
        self.expect((info >> 12) & 3 == want, f"{label}: ERROR_INFO {info:#x}, expected "
                    f"abort source {want}")
        self.progress(f"{label}: stopped at edge {stop_edge}, one pattern unloaded")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

    async def abort_in_load(self):
        """ABORT in the second load: that pattern is neither captured nor unloaded."""
        label = "ABORT in a re-run load"
        run = self.run_fields()
        target = self.session(patterns=6, checkpoint=3)
        sessions = [self.rerun_session(1, 0), target]
        self.with_goldens(run, sessions)
        words = self.chan_in_words(run, sessions)
        result = self.model.run(run, sessions, self.cut_model, abort=(0, 0, "key"))
        await self.program(run, sessions)
        self.start_feeder(words)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge, limit_cycles=self.rerun_cycles(run, sessions))
        line = timeline.RerunTimeline.for_rerun(run, target, self.params)
        middle = anchor + line.period + line.length * line.div // 2
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=middle)
        inside = anchor + line.period < transfer.complete_edge < \
            anchor + line.period + line.length * line.div - 16
        self.expect(inside, f"{label}: ABORT at edge {transfer.complete_edge} missed the load")
        await self.wait_idle(self.rerun_cycles(run, sessions))
        self.stop_feeder()
        plan = self.rerun_plan(run, sessions, result, start_edge, abort=(0, 1, False))
        await self.finish(plan, label)
        self.progress(f"{label}: ABORT at edge {transfer.complete_edge}, one pattern unloaded")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

    async def abort_in_fast_forward(self):
        """ABORT in a long fast-forward: the session ends without a load."""
        label = "ABORT in the fast-forward"
        run = self.run_fields()
        target = self.session(patterns=9, reseed=0, checkpoint=3)
        sessions = [self.rerun_session(1, 2), target]
        self.with_goldens(run, sessions)
        first, _ = config_check.rerun_patterns(target, 2)
        steps = timeline.fast_forward_steps(target, first, self.params["MAX_CHAIN_LEN"])
        result = self.model.run(run, sessions, self.cut_model, abort=(0, -1, "key"))
        await self.program(run, sessions)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=on_edge + 24)
        await self.wait_idle(self.rerun_cycles(run, sessions))
        plan = self.rerun_plan(run, sessions, result, start_edge, abort=(0, -1, False))
        report = await self.finish(plan, label)
        if report.stop_edge is not None:
            self.expect(report.stop_edge < on_edge + steps,
                        f"{label}: scan enable fell at edge {report.stop_edge}, after a "
                        f"fast-forward of {steps} steps from edge {on_edge} would have ended")
        self.progress(f"{label}: ABORT at edge {transfer.complete_edge} in a fast-forward of "
                      f"{steps} steps, stop at edge {report.stop_edge}")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

    async def abort_in_window(self, label, last):
        """ABORT between the capture pulses of a re-run window. The window keeps every
        pulse and the raw unload of its pattern still runs before the exit. With last set,
        the window is that of the interval's last pattern, so the re-run has run to its
        end, and the BIST session after it must not start."""
        pulses = dict(pulse_count=[3, 2] + [1] * 6, pulse_start=[0, 1] + [0] * 6)
        if last:
            run = self.run_fields(sessions=3, se_pre=3, se_post=2)
            target = self.session(patterns=3, checkpoint=1, **pulses)
            after = self.session(patterns=2, seed_base=1, golden_base=3)
            sessions = [target, self.rerun_session(0, 1), after]
            index = 1
        else:
            run = self.run_fields(se_pre=3, se_post=2)
            target = self.session(patterns=4, checkpoint=2, **pulses)
            sessions = [self.rerun_session(1, 0), target]
            index = 0
        self.with_goldens(run, sessions)
        words = self.chan_in_words(run, sessions)
        result = self.model.run(run, sessions, self.cut_model, abort=(index, 0, "key"))
        record = result.records[index]
        self.expect(record.ran != record.aborted and record.ran == last,
                    f"{label}: the model gives {record} for the aborted re-run")
        await self.program(run, sessions)
        self.start_feeder(words)
        start_edge = await self.start()

        # Find the re-run's first shift pulse
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge, limit_cycles=self.rerun_cycles(run, sessions))
        if index:
            bist = timeline.LoadTimeline.for_session(run, target, self.params)
            last_pulse = anchor + max(max(timeline.session_clock_edges(
                bist, target.patterns, d) or [0]) for d in range(self.params["NUM_DOMAINS"]))
            anchor = await self.next_pulse(last_pulse,
                                           limit_cycles=self.rerun_cycles(run, sessions))

        # Complete the key after the first capture pulse of the window
        line = timeline.RerunTimeline.for_rerun(run, target, self.params)
        inside = anchor + line.capture_slot(1)
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=inside - 3)
        stop_edge = transfer.complete_edge
        window = (anchor + line.capture_slot(0), anchor + line.capture_slot(line.nslot - 1))
        self.expect(window[0] < stop_edge <= window[1],
                    f"{label}: ABORT at edge {stop_edge} is not between the first and the last "
                    f"capture pulse of the window ({window[0]} to {window[1]})")

        # Expect the window and its raw unload, then the exit
        await self.wait_idle(self.rerun_cycles(run, sessions))
        self.stop_feeder()
        plan = self.rerun_plan(run, sessions, result, start_edge, abort=(index, 0, True))
        report = await self.finish(plan, label)
        info = await self.regs.read(regs.ERROR_INFO)
        self.expect((info >> 12) & 7 == regs.ABORT_KEY_SOURCE,
                    f"{label}: ERROR_INFO {info:#x}, expected abort source "
                    f"{regs.ABORT_KEY_SOURCE}")
        if index:
            first, end = config_check.rerun_patterns(target, 1)
            self.compare_si(label, report.si_slices.get(0, []), report.si_slices.get(1, []),
                            first, end)
        self.progress(f"{label}: ABORT at edge {stop_edge} in the window from edge "
                      f"{anchor + line.w0}, {report.raw_bits_checked} raw bits checked, "
                      f"record {'ran' if record.ran else 'aborted'}, sticky "
                      f"{self.mirror.sticky:#x}")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

    async def jtag_scenario(self):
        await self.stop_in_raw_unload("ABORT in a raw unload", "key")
        await self.abort_in_load()
        await self.abort_in_window("ABORT in a re-run capture window", last=False)
        await self.abort_in_window("ABORT in the last re-run capture window", last=True)
        await self.abort_in_fast_forward()
        await self.stop_in_raw_unload("TAP reset in a TAP-started re-run", "tap")


@pyuvm.test(timeout_time=RERUN_TIMEOUT_MS, timeout_unit="ms")
class RerunResetTest(RerunTest):
    """rst_n in a raw unload, an access in the first cycle after it, then a full re-run."""

    async def jtag_scenario(self):
        dut = cocotb.top
        run = self.run_fields()
        target = self.session(patterns=4, checkpoint=2, **ONE_PULSE)
        sessions = [self.rerun_session(1, 1), target]
        self.with_goldens(run, sessions)
        words = self.chan_in_words(run, sessions)
        await self.program(run, sessions)
        self.start_feeder(words)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge, limit_cycles=self.rerun_cycles(run, sessions))
        line = timeline.RerunTimeline.for_rerun(run, target, self.params)
        await wait_until(edge_time(anchor + line.raw_pulse(line.raw_length // 3) + 1)
                         + HALF_PERIOD_PS)
        self.expect(read_value(dut.cut_test_mode) == 1, "the re-run is not in test mode")

        # Check that every output takes its reset value at once
        dut.rst_n.value = 0
        await ReadOnly()
        for name in ("cut_se", "cut_si", "cut_test_mode", "cut_tp_ctrl_en", "cut_tp_obs_en",
                     "rst_req", "irq", "chan_out", "chan_strobe", "PREADY", "PSLVERR", "PRDATA"):
            value = read_value(getattr(dut, name))
            self.expect(value == 0, f"{name} is {value:#x} while rst_n is low in a raw unload")
        reset_edge = current_cycle()
        self.mirror.reset()
        self.env.scoreboard.mode = "idle"
        await wait_cycles(6)
        dut.rst_n.value = 1
        release = current_cycle()

        # Read in the first cycle that the block accepts
        await self.regs.read(regs.STICKY, at_edge=release + 2)
        await self.read_everything()
        self.stop_feeder()
        # Look from the fall of rst_n, half a cycle after a raw edge that may set both
        fall_ps = edge_time(reset_edge) + HALF_PERIOD_PS
        late = [change for change in self.chan_out.changes(fall_ps) if change[2]]
        strobes = [change for change in self.env.cut["chan_strobe"].changes(fall_ps)
                   if change[2]]
        self.expect(not late and not strobes,
                    f"chan_out or chan_strobe rose after the reset: {late[:2]} {strobes[:2]}")
        self.progress(f"rst_n at edge {reset_edge} in a raw unload, first access at edge "
                      f"{release + 2}")

        # Program again and re-run to the end
        run.sessions = 1
        await self.rerun(run, sessions, "re-run after rst_n")


# Configuration errors


@pyuvm.test(timeout_time=RERUN_TIMEOUT_MS, timeout_unit="ms")
class RerunConfigErrorTest(RerunTest):
    """Codes 14 and 15, and a target's own code reported in the re-run session."""

    def cases(self):
        n = self.params["NUM_SESSIONS"]
        bist = dict(patterns=4, checkpoint=2)
        cases = [
            ("re-run of a session past NUM_SESSIONS", 1,
             [Session(mode=regs.MODE_RERUN, diag_session=n), bist], 14),
            ("re-run of a top-up session", 1,
             [Session(mode=regs.MODE_RERUN, diag_session=1), dict(mode=regs.MODE_TOPUP)], 14),
            ("re-run of a re-run session", 2,
             [bist, Session(mode=regs.MODE_RERUN, diag_session=1)], 14),
            ("re-run of an interval past the last", 1,
             [Session(mode=regs.MODE_RERUN, diag_session=1, diag_interval=2), bist], 15),
            ("re-run of a target without patterns", 1,
             [Session(mode=regs.MODE_RERUN, diag_session=1, diag_interval=7),
              dict(patterns=0)], 6),
            ("re-run of a target with fill 5", 1,
             [Session(mode=regs.MODE_RERUN, diag_session=1), dict(fill=5)], 11),
        ]
        if n < 8:
            cases.insert(1, ("re-run of session 7", 1,
                             [Session(mode=regs.MODE_RERUN, diag_session=7), bist], 14))
        if n < 2:
            cases = [case for case in cases if case[0] == "re-run of session 7"
                     or "past NUM_SESSIONS" in case[0]]
        return cases

    async def jtag_scenario(self):
        codes = set()
        for label, count, entries, code in self.cases():
            run = self.run_fields(sessions=count, irq_en=regs.STICKY_CONFIG_ERROR)
            sessions = [entry if isinstance(entry, Session) else self.session(**entry)
                        for entry in entries]
            sessions += [self.session()] * (self.params["NUM_SESSIONS"] - len(sessions))
            sessions = sessions[:self.params["NUM_SESSIONS"]]
            result = self.model.run(run, sessions, self.cut_model)
            self.expect(result.error_code == code, f"{label}: the model gives code "
                        f"{result.error_code}, the case is built for {code}")
            codes.add(result.error_code)
            await self.run_refused(run, sessions, result, label, self.rerun_plan)
        self.expect({14, 15} <= codes, f"codes raised {sorted(codes)}, 14 and 15 expected")
