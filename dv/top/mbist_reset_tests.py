# Memory session abort, reset and lock tests

import copy

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge, ReadOnly

from dv.model import config_check, regs
from dv.model.mbist import SHIFT, UPDATE, RepairWord
from dv.model.regs import Globals
from dv.top.jtag_agent import MEMORY_SIB, STATUS_DONE, STATUS_ERROR, Request
from dv.top.jtag_tests import BOUND_EDGES, BOUND_TCK_PERIOD_PS, JtagTest
from dv.top.mbist_agent import OP_NOP, OP_SHIFT
from dv.top.mbist_tests import (LOAD, MARCH_C_MINUS, MATS_PLUS, MEMORY_TIMEOUT_MS, REPAIR, SOLID,
                                TEST, MbistTest, stuck)
from dv.top.tb_env import (
    CLOCK_PERIOD_PS,
    HALF_PERIOD_PS,
    RegisterMirror,
    SignalLog,
    current_cycle,
    edge_time,
    now,
    read_value,
    wait_cycles,
    wait_until,
)
from dv.top.top_tests import SIM_TIMEOUT_MS

# Memory 2 has the longest pass that keeps a run short, memory 3 is the smallest
PASS_MEMORY = 2
SMALL_MEMORY = 3

# Second-shift SHIFTs after the UPDATE of a repair load that still write no window word
BETWEEN_SHIFTS = 30

# clk edges allowed from a TAP reset to the pending abort. They cover the TAP-side flop,
# the asynchronously set flop and its two-flop synchronizer, and one more tck period when
# Test-Logic-Reset is reached through tms.
TAP_RESET_EDGES = 4
TAP_RESET_TMS_EDGES = TAP_RESET_EDGES + 5

# Outputs that a refused START must leave alone
QUIET_OUTPUTS = ("mbist_cmd_op", "mbist_cmd_addr", "mbist_cmd_data", "mbist_cmd_background",
                 "mbist_cmd_element", "mbist_cmd_pass", "mbist_cmd_repair", "mbist_mem_sel",
                 "mbist_chain_si", "cut_se", "cut_si", "cut_test_mode", "cut_tp_ctrl_en",
                 "cut_tp_obs_en", "rst_req", "chan_out", "chan_strobe")

# Logic session in front of a repair load, sized so that a timeout can reach the gap
# between the load's two shifts
LEAD_PATTERNS = 14
LEAD_WINDOW = 31
LEAD_TIMEOUT = 9


class MemoryAbortBase(MbistTest):
    """Aborts a memory session at a chosen bus cycle and checks its end against the model."""

    async def scenario(self):
        self.chain_log = []
        cocotb.start_soon(self.sample_chain())
        await super().scenario()

    # Result chain

    async def sample_chain(self):
        """Keep (edge, mbist_chain_si, mbist_chain_so) of the cycle after every SHIFT.

        Reads after the falling edge has settled, because the last collar's lockup latch
        opens at that edge.
        """
        dut = cocotb.top
        previous = OP_NOP
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not read_value(dut.rst_n):
                previous = OP_NOP
                continue
            if previous == OP_SHIFT:
                self.chain_log.append((current_cycle(), read_value(dut.mbist_chain_si),
                                       read_value(dut.mbist_chain_so)))
            previous = read_value(dut.mbist_cmd_op)

    def check_sessions(self, run, sessions, result, start_edge, label, counts, stops):
        # Hand the shared check the chain bits of this run alone, sampled as above. The bus
        # monitor keeps every bit since the start of the simulation and samples
        # mbist_chain_so as the lockup latch opens.
        saved = self.bus.chain_in, self.bus.chain_out
        bits = [entry for entry in self.chain_log if entry[0] > start_edge]
        self.bus.chain_in = [entry[1] for entry in bits]
        self.bus.chain_out = [entry[2] for entry in bits]
        try:
            super().check_sessions(run, sessions, result, start_edge, label, counts, stops)
        finally:
            self.bus.chain_in, self.bus.chain_out = saved

    # Bus regions

    def cycles(self, session):
        return self.mbist.bus_cycles(session)

    def op_index(self, session, op, nth=0):
        """Bus cycle, counted from the first operation, of the nth operation op."""
        return int(np.flatnonzero(self.cycles(session)["op"] == op)[nth])

    def regions(self, session):
        """(first, last) bus cycles of the passes, the chain shifts and the load's UPDATE."""
        timing = self.mbist.timing(session)
        first_op = timing.first_op
        shifts = np.flatnonzero(self.cycles(session)["op"] == SHIFT)
        chain = self.mbist.num_mems * 256
        result = {}
        if session.mbist_mode == LOAD:
            result["first shift"] = (int(shifts[0]), int(shifts[chain - 1]))
            result["update"] = (self.op_index(session, UPDATE), self.op_index(session, UPDATE))
            result["second shift"] = (int(shifts[chain]), int(shifts[-1]))
            return result
        length = timing.pass_length
        result["test pass"] = (1, length)
        if session.mbist_mode == REPAIR:
            verify = length + 26
            result["verify pass"] = (verify + 1, verify + length)
        result["chain shift"] = (int(shifts[0]), int(shifts[-1]))
        result["chain start"] = (timing.chain_start - first_op, timing.chain_start - first_op)
        return result

    async def bus_origin(self, start_edge, session, limit=20000):
        """Edge after which the session's first bus cycle lies, from its first operation."""
        first = int(np.flatnonzero(self.cycles(session)["op"] != 0)[0])
        deadline = current_cycle() + limit
        while True:
            ops = self.bus.since(start_edge)
            if ops:
                return ops[0].edge - first
            if current_cycle() > deadline:
                raise AssertionError(f"no memory operation within {limit} cycles of START")
            await wait_cycles(1)

    def observed_stop(self, label, session, start_edge, origin):
        """Bus cycle of the first missing operation and the edge after which it lies."""
        cycles = self.cycles(session)
        positions = np.flatnonzero(cycles["op"] != 0)
        done = len(self.bus.since(start_edge))
        self.expect(0 < done < len(positions),
                    f"{label}: {done} bus operations of the session's {len(positions)}")
        stop = int(positions[min(done, len(positions)) - 1]) + 1 if done else 0
        if stop < len(cycles["op"]) and cycles["op"][stop] == 0:
            self.fail(f"{label}: the bus stopped before a NOP stretch at cycle {stop}, so the "
                      "abort edge is not known exactly and the case missed its region")
        return stop, origin + stop

    def region_of(self, session, stop):
        for name, (first, last) in self.regions(session).items():
            if first <= stop <= last + 1:
                return name
        return "elsewhere"

    # Session end after an abort

    def check_abort_end(self, label, session, origin, stop_edge):
        """Pulses, memory set, scan enables and exit handshake after the bus stopped."""
        pipe = self.params["MBIST_PIPE"]
        e0 = origin - pipe - 2
        timing = self.mbist.timing(session)
        last_pulse = stop_edge + 8
        cut = self.env.cut
        releases = [t // CLOCK_PERIOD_PS for t, _, new in
                    cut["cut_test_mode"].changes(edge_time(stop_edge)) if not new]
        if not releases:
            self.fail(f"{label}: cut_test_mode never fell after the bus stopped at {stop_edge}")
            return
        release = releases[0]

        # Check the pulses of every domain up to the release
        run_domains = self.mbist.run_domains(session.mbist_mode, session.mem_set)
        chain_domains = self.mbist.chain_domains()
        chain_begun = stop_edge > e0 + timing.chain_start
        for domain in range(self.params["NUM_DOMAINS"]):
            if domain in run_domains:
                first = e0 + 2
            elif domain in chain_domains and chain_begun:
                first = e0 + timing.chain_start + 1
            else:
                first = None
            observed = cut.pulses(domain, e0 + 1, release - 1)
            expected = list(range(first, last_pulse + 1)) if first is not None else []
            if observed != expected:
                self.fail(f"{label}: cut_clk[{domain}] pulsed {len(observed)} times from edge "
                          f"{observed[:1]} to {observed[-1:]} before the release at {release}, "
                          f"expected {len(expected)} from {expected[:1]} to {expected[-1:]}")

        # Check the memory set and the scan enables
        all_domains = self.all_domains()
        held = self.mem_sel.after_edge(last_pulse)
        cleared = self.mem_sel.after_edge(last_pulse + 1)
        self.expect(held == session.mem_set and cleared == 0,
                    f"{label}: mbist_mem_sel {held:#x} after edge {last_pulse} and {cleared:#x} "
                    f"after edge {last_pulse + 1}, expected {session.mem_set:#x} and 0")
        cut_se = cut["cut_se"]
        low, high = cut_se.after_edge(last_pulse + 1), cut_se.after_edge(last_pulse + 2)
        self.expect(low == 0 and high == all_domains,
                    f"{label}: cut_se {low:#x} after edge {last_pulse + 1} and {high:#x} after "
                    f"edge {last_pulse + 2}, expected 0 and {all_domains:#x}")

        # Check the exit handshake order
        stops = [t // CLOCK_PERIOD_PS for t, _, new in
                 cut_se.changes(edge_time(last_pulse + 3)) if new == 0]
        requests = [t // CLOCK_PERIOD_PS for t, _, new in
                    cut["rst_req"].changes(edge_time(last_pulse)) if new]
        ends = [t // CLOCK_PERIOD_PS for t, _, new in
                cut["rst_req"].changes(edge_time(release)) if not new]
        if not stops or not requests or not ends:
            self.fail(f"{label}: exit handshake incomplete, cut_se falls {stops[:1]}, rst_req "
                      f"rises {requests[:1]} and falls {ends[:1]}, release {release}")
            return
        stop = stops[0]
        self.expect(requests[0] == stop + 1 and stop + 1 < release and ends[0] == release + 1,
                    f"{label}: stop at {stop}, rst_req at {requests[0]}, release at {release}, "
                    f"rst_req low at {ends[0]}, expected stop, request one edge later, release "
                    "and the end of the request one edge after the release")
        self.progress(f"{label}: bus stopped after edge {stop_edge}, last pulse {last_pulse}, "
                      f"stop {stop}, release {release}")

    async def read_windows(self):
        words = []
        for memory in range(self.num_mems):
            window = []
            for word in range(regs.MEM_WINDOW_WORDS):
                window.append(await self.regs.read(regs.mem_window_address(memory, 4 * word)))
            words.append(window)
        return words

    async def check_window_words(self, label, before, full):
        """Every window word is its value before the run or the value of the whole run."""
        observed = await self.read_windows()
        kept = written = 0
        for memory in range(self.num_mems):
            for word in range(regs.MEM_WINDOW_WORDS):
                value = observed[memory][word]
                if value == full[memory][word]:
                    written += 1
                elif value == before[memory][word]:
                    kept += 1
                else:
                    self.fail(f"{label}: window {memory} word {word} reads {value:#010x}, "
                              f"neither {before[memory][word]:#010x} from before nor "
                              f"{full[memory][word]:#010x} from the whole session")
        self.progress(f"{label}: {written} window words as the whole session writes them, "
                      f"{kept} others kept")

    def full_session_windows(self, sessions, index):
        """Windows before the run, with START's clearing, and after the whole of session index."""
        reference = copy.deepcopy(self.mbist)
        reference.start()
        before = None
        for position, session in enumerate(sessions[:index + 1]):
            if position == index:
                before = [list(window) for window in reference.windows]
            if session.mode == regs.MODE_MEMORY:
                reference.run_session(session)
        return before, [list(window) for window in reference.windows]

    # Abort cases

    async def abort_case(self, label, sessions, index, fire, source, aim=None, region=None):
        """Run sessions, abort memory session index through fire and check the outcome.

        fire(origin, start_edge) aborts the run and returns the first and last edge at
        which the abort may become pending, or None when nothing bounds it.
        """
        session = sessions[index]
        run = Globals(sessions=len(sessions), irq_en=regs.STICKY_MASK,
                      seeds=self.random_seeds(), **(aim or {}))
        if any(s.mode != regs.MODE_MEMORY for s in sessions):
            self.with_goldens(run, sessions)
        counts = [self.ports.counts(m) for m in range(self.num_mems)]
        before, full = self.full_session_windows(sessions, index)
        await self.program(run, sessions)
        start_edge = await self.start_run()
        origin = await self.bus_origin(start_edge, session)
        bounds = await fire(origin, start_edge)
        await self.wait_idle(self.run_cycles(run, sessions) + 2000)
        return await self.finish_abort(label, run, sessions, index, source, start_edge, origin,
                                       counts, before, full, bounds, region)

    async def start_run(self):
        return await self.start()

    async def finish_abort(self, label, run, sessions, index, source, start_edge, origin, counts,
                           before, full, bounds, region):
        session = sessions[index]
        stop, stop_edge = self.observed_stop(label, session, start_edge, origin)
        landed = self.region_of(session, stop)
        allowed = "unbounded"
        if bounds is not None:
            pipe = self.params["MBIST_PIPE"]
            first, last = bounds
            allowed = f"edges {first + pipe} to {last + pipe}"
            self.expect(first + pipe <= stop_edge <= last + pipe,
                        f"{label}: the bus carries NOP from the cycle after edge {stop_edge}, "
                        f"the abort allows {allowed}")
        if region is not None:
            self.expect(landed == region, f"{label}: the stop at bus cycle {stop} lies in the "
                        f"{landed}, the case aims at the {region}")
        result = self.model.run(run, sessions, self.cut_model, abort=(index, stop, source))
        self.check_abort_end(label, session, origin, stop_edge)
        await self.finish_memory(run, sessions, result, start_edge, label, counts,
                                 stops={index: stop})
        self.check_abort_record(label, index, source)
        await self.check_window_words(label, before, full)
        self.check_repair_outputs(label)
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        self.progress(f"{label}: stopped at bus cycle {stop} in the {landed}, NOP from the "
                      f"cycle after edge {stop_edge}, {allowed}")
        return stop, landed

    def check_abort_record(self, label, index, source):
        """Bit 2 without bit 0 in the record, and done with the right STICKY bit."""
        record = self.mirror.records[index].words()[0]
        flag = regs.STICKY_TIMEOUT if source == "timeout" else regs.STICKY_ABORTED
        self.expect(record & 5 == 4, f"{label}: the model's RES_STATUS is {record:#x}")
        self.expect(self.mirror.sticky & (regs.STICKY_DONE | flag) == regs.STICKY_DONE | flag,
                    f"{label}: the model's STICKY is {self.mirror.sticky:#x}")

    async def next_run(self, label, mem_set):
        """A test session after the abort, which reads every applied repair back."""
        await self.memory_run(Globals(sessions=1, irq_en=regs.STICKY_MASK),
                              [self.mem_session(TEST, mem_set)], f"{label}, next run")
        self.check_repair_outputs(f"{label}, next run")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

    async def program_repair_words(self, words):
        """Write words 5 to 7 of the windows in {memory: RepairWord} over APB."""
        for memory, repair in words.items():
            for word, value in enumerate(repair.words()):
                await self.regs.write(
                    regs.mem_window_address(memory, regs.APPLIED_ROWS_LO + 4 * word), value)
            self.mbist.write_repair(memory, repair)

    def faults(self):
        m2 = self.memories[PASS_MEMORY]
        m3 = self.memories[SMALL_MEMORY]
        return {PASS_MEMORY: [stuck(4, 1, 1), stuck(9, m2.data_width - 1, 0)],
                SMALL_MEMORY: [stuck(2, 5 * m3.col_mux + 3, 1)]}

    async def plant_all(self):
        for memory, faults in self.faults().items():
            await self.plant(memory, faults)

    def new_repair_words(self):
        return {1: RepairWord([0x1A5], [11, None]),
                PASS_MEMORY: RepairWord([0x33, 0x4], [2, None]),
                SMALL_MEMORY: RepairWord([6], [])}


# ABORT key over APB


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class KeyAbortTest(MemoryAbortBase):
    """ABORT key over APB in the test pass, the verify pass, the chain shift and both
    sides of a repair load's UPDATE."""

    def key_fire(self, target):
        """Write the ABORT key so that the bus stops within a cycle of bus cycle target."""

        async def fire(origin, start_edge):
            accept = origin + target - self.params["MBIST_PIPE"] - 1
            if current_cycle() + 4 > accept - 3:
                raise AssertionError(f"the ABORT key for edge {accept} is already late")
            transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=accept - 3)
            self.expect(not transfer.pslverr, "the ABORT key was refused")
            return transfer.complete_edge, transfer.complete_edge + 2

        return fire

    async def key_case(self, label, sessions, index, target, region):
        return await self.abort_case(label, sessions, index, self.key_fire(target), "key",
                                     region=region)

    async def memory_scenario(self):
        await self.plant_all()
        session = self.mem_session(REPAIR, 1 << PASS_MEMORY)
        spans = self.regions(session)

        # Abort the test pass, so no PASS_END changes the repair
        first, last = spans["test pass"]
        await self.key_case("key in the test pass", [session], 0, (first + last) // 2,
                            "test pass")
        self.expect(self.mbist.applied(PASS_MEMORY).rows == [None, None],
                    "the model applies a repair after an abort in the test pass")
        await self.next_run("key in the test pass", 1 << PASS_MEMORY)

        # Abort the verify pass, after PASS_END of the test pass applied the repair
        first, last = spans["verify pass"]
        await self.key_case("key in the verify pass", [session], 0, (first + last) // 2,
                            "verify pass")
        self.expect(self.mbist.applied(PASS_MEMORY).rows != [None, None],
                    "the model applies no repair after an abort in the verify pass")
        await self.next_run("key in the verify pass", 1 << PASS_MEMORY)

        # Add a fault that changes the shadow and abort the chain shift after word 3 of window 2
        await self.plant(PASS_MEMORY, self.faults()[PASS_MEMORY] + [stuck(30, 3, 1)])
        first, _ = spans["chain shift"]
        into = (self.num_mems - 1 - PASS_MEMORY) * 256 + 4 * 32 + 16
        await self.key_case("key in the chain shift", [session], 0, first + into, "chain shift")
        await self.next_run("key in the chain shift", 1 << PASS_MEMORY)

        # Abort a repair load in its first shift and just after its UPDATE
        load = self.mem_session(LOAD, (1 << PASS_MEMORY) | (1 << SMALL_MEMORY))
        load_spans = self.regions(load)
        await self.program_repair_words(self.new_repair_words())
        first, last = load_spans["first shift"]
        await self.key_case("key in the first shift of a repair load", [load], 0,
                            (first + last) // 2, "first shift")
        await self.next_run("key in the first shift of a repair load", load.mem_set)
        await self.program_repair_words(self.new_repair_words())
        update, _ = load_spans["update"]
        stop, _ = await self.key_case("key between the shifts of a repair load", [load], 0,
                                      update + 8, "second shift")
        self.expect(stop - update <= BETWEEN_SHIFTS, f"the key stopped the load at bus cycle "
                    f"{stop}, {stop - update} cycles after its UPDATE")
        for memory in (PASS_MEMORY, SMALL_MEMORY):
            self.expect(self.mbist.applied(memory).rows[:1] ==
                        self.new_repair_words()[memory].rows[:1],
                        f"the model did not apply the loaded repair of memory {memory}")
        await self.next_run("key between the shifts of a repair load", load.mem_set | 0b10)


# ABORT key through the bridge


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class TapKeyAbortTest(JtagTest, MemoryAbortBase):
    """ABORT key through the bridge in both passes, the chain shift and after a repair
    load's UPDATE."""

    async def scenario(self):
        await MemoryAbortBase.scenario(self)

    async def memory_scenario(self):
        await JtagTest.scenario(self)

    def bridge_fire(self, target, latency):
        """Write the ABORT key through SIB 0 with Update-DR latency edges before target."""

        async def fire(origin, start_edge):
            await self.port.ensure_open(0)
            update_ps = edge_time(origin + target - latency)
            request = Request(True, regs.CTRL // 4, regs.ABORT_KEY)
            scan, _ = await self.port.scan(requests={0: request}, update_after_ps=update_ps)
            segment = await self.port.poll(0)
            self.check_bridge(True, regs.CTRL, regs.ABORT_KEY, segment, "ABORT through the bridge")
            self.update_edge = -(-scan.update_ps // CLOCK_PERIOD_PS)
            bound = scan.update_ps + (BOUND_EDGES - 1) * self.driver.clock.period_ps
            return self.update_edge, bound // CLOCK_PERIOD_PS + 2

        return fire

    async def jtag_scenario(self):
        await self.set_tck(BOUND_TCK_PERIOD_PS)
        await self.plant_all()
        session = self.mem_session(REPAIR, 1 << PASS_MEMORY)
        spans = self.regions(session)
        pipe = self.params["MBIST_PIPE"]

        # Abort the test pass and learn the delay from Update-DR to the stop
        first, last = spans["test pass"]
        target = (first + last) // 2
        stop, _ = await self.abort_case("bridge key in the test pass", [session], 0,
                                        self.bridge_fire(target, 0), "key", region="test pass")
        origin = self.last_origin
        latency = origin + stop - self.update_edge
        self.progress(f"the bus stops {latency} edges after the edge that follows Update-DR "
                      f"(MBIST_PIPE {pipe})")
        await self.next_run("bridge key in the test pass", 1 << PASS_MEMORY)

        # Abort the verify pass and the chain shift
        first, last = spans["verify pass"]
        await self.abort_case("bridge key in the verify pass", [session], 0,
                              self.bridge_fire((first + last) // 2, latency), "key",
                              region="verify pass")
        first, last = spans["chain shift"]
        await self.abort_case("bridge key in the chain shift", [session], 0,
                              self.bridge_fire(first + 400, latency), "key", region="chain shift")
        await self.next_run("bridge key aborts", 1 << PASS_MEMORY)

        # Abort a repair load just after its UPDATE
        load = self.mem_session(LOAD, (1 << PASS_MEMORY) | (1 << SMALL_MEMORY))
        await self.program_repair_words(self.new_repair_words())
        update, _ = self.regions(load)["update"]
        stop, _ = await self.abort_case("bridge key between the shifts of a repair load",
                                        [load], 0,
                                        self.bridge_fire(update + BETWEEN_SHIFTS // 2, latency),
                                        "key", region="second shift")
        self.expect(stop - update <= BETWEEN_SHIFTS, f"the bridge key stopped the load at bus "
                    f"cycle {stop}, {stop - update} cycles after its UPDATE")
        await self.next_run("bridge key in a repair load", load.mem_set)

    async def bus_origin(self, start_edge, session, limit=20000):
        self.last_origin = await super().bus_origin(start_edge, session, limit)
        return self.last_origin


# Timeout


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class TimeoutAbortTest(MemoryAbortBase):
    """Run timeout in the test pass, the verify pass, the chain shift and between the
    shifts of a repair load."""

    def timeout_fire(self, units):
        async def fire(origin, start_edge):
            expiry = start_edge + 1024 * units
            return expiry, expiry + 2

        return fire

    async def timeout_case(self, label, sessions, units, region):
        return await self.abort_case(label, sessions, len(sessions) - 1, self.timeout_fire(units),
                                     "timeout", aim=dict(timeout=units), region=region)

    def lead_session(self, window):
        """Logic session whose capture window lasts window cycles at DIV 2."""
        pre = max(1, min(15, window - 2))
        post = max(1, min(15, window - pre - 1))
        slots = window - pre - post
        if not 1 <= slots <= 16:
            raise ValueError(f"a window of {window} cycles cannot be built")
        session = self.session(patterns=LEAD_PATTERNS, pulse_start=[slots - 1] * 8,
                               pulse_count=[1] * 8, domains=self.all_domains())
        return session, dict(se_pre=pre, se_post=post)

    async def memory_scenario(self):
        await self.plant_all()
        session = self.mem_session(REPAIR, 1 << PASS_MEMORY)

        # Let the timeout fall in each part of a repair session of memory 2
        for units, region in ((1, "test pass"), (2, "verify pass"), (3, "chain shift")):
            await self.timeout_case(f"timeout in the {region}", [session], units, region)
            await self.next_run(f"timeout in the {region}", 1 << PASS_MEMORY)

        # Aim the timeout after a repair load's UPDATE by the length of a logic session
        # before it. A window cycle moves the load by about one cycle per load of the
        # logic session, and each attempt corrects the aim from where it landed.
        load = self.mem_session(LOAD, (1 << PASS_MEMORY) | (1 << SMALL_MEMORY))
        update, _ = self.regions(load)["update"]
        window, slope, landed = LEAD_WINDOW, LEAD_PATTERNS + 1, None
        history = []
        for attempt in range(3):
            await self.program_repair_words(self.new_repair_words())
            lead, shift_cfg = self.lead_session(window)
            sessions = [lead, load]
            label = f"timeout in a repair load, attempt {attempt + 1} with window {window}"
            stop, landed = await self.abort_case(
                label, sessions, 1, self.timeout_fire(LEAD_TIMEOUT), "timeout",
                aim=dict(timeout=LEAD_TIMEOUT, **shift_cfg))
            await self.next_run(label, load.mem_set)
            history.append((window, stop))
            if landed == "second shift" and stop - update <= BETWEEN_SHIFTS:
                break
            if len(history) >= 2 and history[-1][0] != history[-2][0]:
                slope = (history[-2][1] - history[-1][1]) / (history[-1][0] - history[-2][0]) \
                    or slope
            wanted = update + BETWEEN_SHIFTS // 2
            window = max(3, min(46, round(window + (stop - wanted) / slope)))
        self.expect(landed == "second shift" and stop - update <= BETWEEN_SHIFTS,
                    f"the timeout never fell between the shifts of the repair load, stops "
                    f"{history} with the UPDATE at bus cycle {update}")


# Cold reset


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class ColdResetTest(MemoryAbortBase):
    """rst_n in the test pass, the chain shift and a repair load's second shift, then an
    APB access in the first cycle allowed and a test that finds every repair gone."""

    async def give_repair(self, label):
        await self.plant_all()
        mem_set = (1 << PASS_MEMORY) | (1 << SMALL_MEMORY)
        await self.memory_run(Globals(sessions=1, irq_en=regs.STICKY_MASK),
                              [self.mem_session(REPAIR, mem_set)], f"{label}, repair first")
        for memory in (PASS_MEMORY, SMALL_MEMORY):
            self.expect(any(row is not None for row in self.mbist.applied(memory).rows),
                        f"{label}: the model repairs nothing in memory {memory}")
        self.check_repair_outputs(f"{label}, repair first")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

        # Remove the faults, so that a repair left in place would show in the next test
        for memory in (PASS_MEMORY, SMALL_MEMORY):
            await self.plant(memory, [])

    async def reset_case(self, label, session, target, region, write_first):
        dut = cocotb.top
        await self.give_repair(label)
        if session.mbist_mode == LOAD:
            await self.program_repair_words(self.new_repair_words())
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        await self.program(run, [session])
        start_edge = await self.start()
        origin = await self.bus_origin(start_edge, session)

        # Assert rst_n after the bus monitor has sampled bus cycle target
        reset_edge = origin + target
        await wait_until(edge_time(reset_edge) + HALF_PERIOD_PS + 2000)
        done = len(self.bus.since(start_edge))
        dut.rst_n.value = 0
        await ReadOnly()
        for name in ("cut_test_mode", "cut_se", "rst_req", "irq", "PREADY", "mbist_mem_sel",
                     "mbist_chain_si") + tuple(f"mbist_cmd_{field}" for field in (
                         "op", "addr", "data", "background", "element", "pass", "repair")):
            value = read_value(getattr(dut, name))
            self.expect(value == 0, f"{label}: {name} is {value:#x} at once after rst_n fell")
        self.cold_reset_model()
        self.check_repair_outputs(f"{label}, at once after rst_n fell")
        stopped = self.cycles(session)["op"]
        positions = np.flatnonzero(stopped != 0)
        landed = self.region_of(session, int(positions[done - 1]) + 1 if done else 0)
        self.expect(landed == region, f"{label}: rst_n fell in the {landed}, the case aims at "
                    f"the {region}")
        self.env.scoreboard.mode = "idle"

        # Hold the reset with every gate open and the bus quiet
        await wait_cycles(5)
        for domain in range(self.params["NUM_DOMAINS"]):
            pulses = self.env.cut.pulses(domain, reset_edge + 1, reset_edge + 5)
            self.expect(pulses == list(range(reset_edge + 1, reset_edge + 6)),
                        f"{label}: cut_clk[{domain}] pulsed at {pulses} under rst_n, expected "
                        "every edge")
        dut.rst_n.value = 1
        release = current_cycle()

        # Access the block in the first cycle it accepts
        if write_first:
            address = regs.mem_window_address(SMALL_MEMORY, regs.APPLIED_ROWS_LO)
            transfer = await self.regs.write(address, 0x0005_0003, at_edge=release + 2)
        else:
            transfer = await self.regs.access(False, regs.STICKY, at_edge=release + 2)
        self.expect(transfer.setup_edge == release + 2 and not transfer.pslverr,
                    f"{label}: first access set up at edge {transfer.setup_edge} with PSLVERR "
                    f"{transfer.pslverr}, rst_n rose after edge {release}")
        if write_first:
            await self.regs.read(address)
            await self.regs.write(address, 0)

        # Read every register back at its reset value
        await self.read_everything()
        quiet = self.bus.since(reset_edge)
        self.expect(not quiet, f"{label}: {len(quiet)} bus operations after rst_n, first "
                    f"{quiet[0] if quiet else ''}")
        changes = self.mem_sel.changes(edge_time(reset_edge + 1))
        self.expect(not changes, f"{label}: mbist_mem_sel changed after rst_n: {changes[:2]}")
        self.check_repair_outputs(f"{label}, after the release")
        self.progress(f"{label}: rst_n fell after edge {reset_edge} in the {landed}, first "
                      f"access set up at edge {transfer.setup_edge}")

        # Repair again, which must find nothing to keep and nothing to repair
        mem_set = (1 << PASS_MEMORY) | (1 << SMALL_MEMORY)
        await self.memory_run(Globals(sessions=1, irq_en=regs.STICKY_MASK),
                              [self.mem_session(REPAIR, mem_set)], f"{label}, repair after")
        for memory in (PASS_MEMORY, SMALL_MEMORY):
            self.expect(self.window(memory)[5:8] == [0, 0, 0] and self.status(memory) == 1,
                        f"{label}: the model's window {memory} after the reset is "
                        f"{[hex(word) for word in self.window(memory)]}")
        self.check_repair_outputs(f"{label}, repair after")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

    async def memory_scenario(self):
        session = self.mem_session(REPAIR, 1 << PASS_MEMORY)
        spans = self.regions(session)
        first, last = spans["test pass"]
        await self.reset_case("rst_n in the test pass", session, (first + last) // 2,
                              "test pass", write_first=False)
        first, _ = spans["chain shift"]
        await self.reset_case("rst_n in the chain shift", session, first + 300, "chain shift",
                              write_first=True)
        load = self.mem_session(LOAD, (1 << PASS_MEMORY) | (1 << SMALL_MEMORY))
        first, _ = self.regions(load)["second shift"]
        await self.reset_case("rst_n in the second shift of a repair load", load, first + 100,
                              "second shift", write_first=False)


# TAP resets


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class TapResetAbortTest(JtagTest, MemoryAbortBase):
    """trst_n and tms resets abort a memory run started through the TAP, and leave one
    started over APB running, with APB and TAP accesses right after each reset."""

    async def scenario(self):
        await MemoryAbortBase.scenario(self)

    async def memory_scenario(self):
        await JtagTest.scenario(self)

    async def start_run(self):
        if self.tap_started:
            return await self.bridge_start()
        return await self.start()

    async def finish_abort(self, *args, **kwargs):
        self.mirror.IDLE_STATUS_MASK = RegisterMirror.IDLE_STATUS_MASK & ~regs.STATUS_FROM_TAP
        try:
            outcome = await super().finish_abort(*args, **kwargs)
        finally:
            del self.mirror.IDLE_STATUS_MASK
        status = await self.regs.read(regs.STATUS)
        self.expect(status & regs.STATUS_FROM_TAP, f"STATUS {status:#x} after a run started "
                    "through the TAP lacks bit 2")
        info = await self.regs.read(regs.ERROR_INFO)
        self.expect((info >> 12) & 3 == regs.ABORT_TAP_RESET,
                    f"ERROR_INFO {info:#x} after a TAP reset, expected abort source 2")
        return outcome

    async def tap_reset(self, kind, edge):
        """Reset the TAP after edge and return the range of abort pending edges it allows."""
        if kind == "trst_n":
            await wait_until(edge_time(edge) + HALF_PERIOD_PS)
            await self.driver.assert_trst()
            await self.driver.idle(4)
            await self.driver.release_trst()
            return edge + 1, edge + TAP_RESET_EDGES
        await self.driver.idle_until(edge_time(edge - 12))
        entered = await self.driver.reset_tms()
        reset_edge = entered // CLOCK_PERIOD_PS
        return reset_edge + 1, reset_edge + TAP_RESET_TMS_EDGES

    async def access_after(self, label):
        """An APB read and a bridge read, both starting in the first cycle after a reset."""
        now_edge = current_cycle()
        late = edge_time(now_edge) + HALF_PERIOD_PS <= now()
        apb = cocotb.start_soon(self.regs.access(False, regs.STICKY,
                                                 at_edge=now_edge + (2 if late else 1)))
        segment = await self.bridge_read(regs.STATUS, label=f"{label}: bridge read after it")
        transfer = await apb
        self.expect(not transfer.pslverr and segment.status == STATUS_DONE,
                    f"{label}: APB read PSLVERR {transfer.pslverr}, bridge read "
                    f"{segment.status_name}")

    def reset_fire(self, kind, target, label):
        async def fire(origin, start_edge):
            bounds = await self.tap_reset(kind, origin + target)
            await self.access_after(label)
            return bounds

        return fire

    async def jtag_scenario(self):
        await self.plant_all()
        session = self.mem_session(REPAIR, 1 << PASS_MEMORY)
        spans = self.regions(session)
        middle = sum(spans["test pass"]) // 2
        shift = spans["chain shift"][0] + 400

        # Abort runs started through the TAP
        self.tap_started = True
        for kind, target, region in (("trst_n", middle, "test pass"),
                                     ("tms", middle, "test pass"),
                                     ("trst_n", shift, "chain shift"),
                                     ("tms", shift, "chain shift")):
            label = f"{kind} reset in the {region} of a run started through the TAP"
            await self.abort_case(label, [session], 0, self.reset_fire(kind, target, label),
                                  "tap", region=region)
            await self.next_run(label, 1 << PASS_MEMORY)

        # Leave a run started over APB running through both resets
        self.tap_started = False
        label = "TAP resets in a run started over APB"
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        counts = [self.ports.counts(m) for m in range(self.num_mems)]
        result = self.model.run(run, [session], self.cut_model)
        await self.program(run, [session])
        start_edge = await self.start()
        origin = await self.bus_origin(start_edge, session)
        await self.tap_reset("trst_n", origin + middle)
        await self.access_after(f"{label}, trst_n")
        await self.tap_reset("tms", origin + shift)
        await self.access_after(f"{label}, tms")
        await self.wait_idle(self.run_cycles(run, [session]))
        await self.finish_memory(run, [session], result, start_edge, label, counts)
        self.expect(not self.mirror.sticky & regs.STICKY_ABORTED,
                    f"{label}: the model aborts the run")
        self.check_repair_outputs(label)
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)


# Lock


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class LockedWriteTest(MemoryAbortBase):
    """Every write but the ABORT key is refused during a memory session and changes
    nothing, and every read is answered."""

    async def memory_scenario(self):
        await self.plant_all()
        mem_set = (1 << PASS_MEMORY) | (1 << SMALL_MEMORY)
        await self.memory_run(Globals(sessions=1, irq_en=regs.STICKY_MASK),
                              [self.mem_session(REPAIR, mem_set)], "run before the lock")
        await self.program_repair_words({1: self.new_repair_words()[1]})

        # Start a session long enough for writes and reads of every address
        session = self.mem_session(REPAIR, 1 << PASS_MEMORY, MARCH_C_MINUS)
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        counts = [self.ports.counts(m) for m in range(self.num_mems)]
        result = self.model.run(run, [session], self.cut_model)
        await self.program(run, [session])
        start_edge = await self.start()
        await self.bus_origin(start_edge, session)

        # Write every mapped address, the keys other than ABORT included
        addresses = self.mapped_addresses()
        accepted = []
        for addr in addresses:
            if addr == regs.CTRL:
                for data, strobe in ((regs.START_KEY, 0xF), (regs.ABORT_KEY, 0x7),
                                     (regs.ABORT_KEY ^ 1, 0xF), (0, 0xF)):
                    transfer = await self.regs.write(addr, data, strb=strobe)
                    if not transfer.pslverr:
                        accepted.append((addr, data, strobe))
                continue
            strobe = 0xF if self.rng.random() < 0.7 else self.rng.randrange(16)
            transfer = await self.regs.write(addr, self.rng.getrandbits(32), strb=strobe)
            if not transfer.pslverr:
                accepted.append((addr, transfer.wdata, strobe))
        self.expect(not accepted, f"{len(accepted)} writes accepted during the memory session, "
                    f"first {[hex(value) for value in accepted[0]] if accepted else ''}")

        # Read every mapped address and some unmapped ones
        refused_reads = 0
        for addr in addresses + self.unmapped_addresses()[:8]:
            transfer = await self.regs.access(False, addr)
            refused_reads += transfer.pslverr
        running = self.env.cut["cut_test_mode"].value
        self.expect(running, "the memory session ended before the traffic, so part of it met "
                    "an idle block")
        self.progress(f"{len(addresses) + 3} writes refused and {len(addresses)} reads answered "
                      f"during the session, {refused_reads} unmapped reads refused")

        # Check the run and every register after it
        await self.wait_idle(self.run_cycles(run, [session]))
        await self.finish_memory(run, [session], result, start_edge, "locked run", counts)
        await self.read_everything()


# Windows through the TAP


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class TapWindowTest(JtagTest, MemoryAbortBase):
    """Memory sessions programmed and started through the TAP, with every window read
    through SIB 7."""

    async def scenario(self):
        await MemoryAbortBase.scenario(self)

    async def memory_scenario(self):
        await JtagTest.scenario(self)

    async def tap_run(self, label, session, busy_accesses=False):
        """Program session 0 and start it through the bridge, then check the run."""
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        words = session.words(self.params)
        for addr, data in ((regs.SESSION_BASE + regs.SESS_CTRL, words[regs.SESS_CTRL]),
                           (regs.SESSION_BASE + regs.MBIST, words[regs.MBIST]),
                           (regs.SESSION_BASE + regs.MEM_SET, words[regs.MEM_SET]),
                           (regs.RUN_CFG, run.sessions), (regs.IRQ_EN, run.irq_en)):
            await self.bridge_write(addr, data)
        counts = [self.ports.counts(m) for m in range(self.num_mems)]
        result = self.model.run(run, [session], self.cut_model)
        start_edge = await self.bridge_start()

        # Try the lock through the bridge while the session runs
        if busy_accesses:
            for addr, sib in ((regs.mem_window_address(SMALL_MEMORY, regs.APPLIED_COLS),
                               MEMORY_SIB),
                              (regs.mem_window_address(PASS_MEMORY, regs.APPLIED_ROWS_LO),
                               MEMORY_SIB),
                              (regs.SESSION_BASE + regs.MEM_SET, None)):
                segment = await self.bridge_write(addr, 0x00FF_00FF, sib=sib)
                self.expect(segment.status == STATUS_ERROR,
                            f"{label}: bridge write to {addr:#06x} while busy ended "
                            f"{segment.status_name}")
            segment = await self.bridge_read(regs.mem_window_address(PASS_MEMORY), sib=MEMORY_SIB)
            self.expect(segment.status == STATUS_DONE,
                        f"{label}: bridge read of window {PASS_MEMORY} while busy ended "
                        f"{segment.status_name}")
            self.expect(self.env.cut["cut_test_mode"].value,
                        f"{label}: the session ended before the bridge accesses")

        await self.wait_idle(self.memory_cycles(session) + 2000)
        self.mirror.IDLE_STATUS_MASK = RegisterMirror.IDLE_STATUS_MASK & ~regs.STATUS_FROM_TAP
        try:
            await self.finish_memory(run, [session], result, start_edge, label, counts)
        finally:
            del self.mirror.IDLE_STATUS_MASK
        status = await self.regs.read(regs.STATUS)
        self.expect(status & regs.STATUS_FROM_TAP,
                    f"{label}: STATUS {status:#x} lacks bit 2 after a TAP-started run")

    async def windows_over_tap(self, label):
        """Read every window word through SIB 7, the record and STICKY through theirs."""
        for memory in range(self.num_mems):
            for word in range(regs.MEM_WINDOW_WORDS):
                await self.bridge_read(regs.mem_window_address(memory, 4 * word), sib=MEMORY_SIB,
                                       label=f"{label}: window {memory} word {word} over the TAP")
        await self.bridge_read(regs.result_address(0), label=f"{label}: RES_STATUS over the TAP")
        await self.bridge_read(regs.STICKY, label=f"{label}: STICKY over the TAP")
        self.progress(f"{label}: {self.num_mems} windows read through SIB {MEMORY_SIB}")

    async def jtag_scenario(self):
        # Write repair words through SIB 7 and load them from a run started over the TAP
        for memory, repair in self.new_repair_words().items():
            for word, value in enumerate(repair.words()):
                await self.bridge_write(
                    regs.mem_window_address(memory, regs.APPLIED_ROWS_LO + 4 * word), value,
                    sib=MEMORY_SIB)
            self.mbist.write_repair(memory, repair)
        load = self.mem_session(LOAD, 0b1110)
        await self.tap_run("repair load over the TAP", load)
        self.check_repair_outputs("repair load over the TAP")
        await self.windows_over_tap("repair load over the TAP")
        await self.bridge_write(regs.STICKY, regs.STICKY_MASK)

        # Repair three memories over the TAP and try the lock through the bridge
        await self.plant_all()
        session = self.mem_session(REPAIR, 0b1110)
        await self.tap_run("repair over the TAP", session, busy_accesses=True)
        self.check_repair_outputs("repair over the TAP")
        await self.windows_over_tap("repair over the TAP")


# Configuration check


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class CheckOrderTest(MemoryAbortBase):
    """Codes 5, 16, 17 and 18 in their order, each naming its session, and START refused
    without a change on the CUT side."""

    def bad(self, mode, mem_set, algorithm=MATS_PLUS, backgrounds=SOLID):
        return self.mem_session(mode, mem_set, algorithm, backgrounds)

    def cases(self):
        n = self.num_mems
        good_memory = self.mem_session(TEST, 1 << SMALL_MEMORY)
        good_logic = self.session(patterns=2)
        return [
            # (label, sessions, code, session, run fields)
            ("memory mode 3 before an empty set", [self.bad(3, 0, 9, 0)], 5, 0, {}),
            ("empty set before the algorithm", [good_memory, self.bad(REPAIR, 0, 3, 0)], 16, 1,
             {}),
            ("memory NUM_MEMS", [good_logic, good_memory, self.bad(TEST, 1 << n, 3, 0)], 16, 2,
             {}),
            ("memory 15 in a repair load", [good_memory, good_memory, good_logic,
                                            self.bad(LOAD, 1 | 1 << 15)], 16, 3, {}),
            ("algorithm 3 before the backgrounds", [good_logic, self.bad(TEST, 1, 3, 0)], 17, 1,
             {}),
            ("algorithm 15 in a repair session", [self.bad(REPAIR, 0b11, 15)], 17, 0, {}),
            ("no background", [good_memory, good_logic, good_memory,
                               self.bad(REPAIR, 0b1000, MARCH_C_MINUS, 0)], 18, 3, {}),
            ("the first failing session counts", [good_memory, self.bad(TEST, 2, 1, 0),
                                                  self.bad(3, 1)], 18, 1, {}),
            ("a global code comes first", [self.bad(3, 0)], 3, 0, {"se_pre": 0}),
        ]

    def passing_cases(self):
        load = self.bad(LOAD, 1 << SMALL_MEMORY, 9, 0)
        junk = self.mem_session(TEST, 1 << SMALL_MEMORY)
        junk.patterns, junk.domains, junk.fill, junk.dynamic_masking = 0, 0, 7, 1
        junk.xslices = [4095] + [None] * 7
        junk.diag_session = 7
        return [("a repair load ignores the algorithm and backgrounds", load),
                ("a memory session ignores the logic fields", junk)]

    async def memory_scenario(self):
        dut = cocotb.top
        logs = {name: SignalLog(getattr(dut, name)) for name in QUIET_OUTPUTS}
        for log in logs.values():
            cocotb.start_soon(log.watch())

        # Leave results, windows and sticky bits that a refused START must keep
        await self.plant_all()
        await self.memory_run(Globals(sessions=1, irq_en=regs.STICKY_MASK),
                              [self.mem_session(REPAIR, 0b1100)], "run before the checks")

        for label, sessions, code, index, fields in self.cases():
            run = Globals(sessions=len(sessions), irq_en=regs.STICKY_CONFIG_ERROR,
                          seeds=self.random_seeds(), **fields)
            result = self.model.run(run, sessions, self.cut_model)
            self.expect((result.error_code, result.error_session) == (code, index),
                        f"{label}: the model gives code {result.error_code} in session "
                        f"{result.error_session}, the case is code {code} in session {index}")
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
            await self.program(run, sessions)
            counts = [self.ports.counts(m) for m in range(self.num_mems)]
            start_edge = await self.start()
            idle_edge = await self.wait_idle(400)
            await self.finish_memory(run, sessions, result, start_edge, label, counts,
                                     entered=False)

            # Check that nothing moved on the CUT side and every gate stayed open
            window = (edge_time(start_edge - 2), edge_time(idle_edge + 2))
            for name, log in logs.items():
                changes = log.changes(*window)
                self.expect(not changes, f"{label}: {name} changed during the refused START: "
                            f"{changes[:2]}")
            for domain in range(self.params["NUM_DOMAINS"]):
                pulses = self.env.cut.pulses(domain, start_edge, idle_edge)
                self.expect(pulses == list(range(start_edge, idle_edge + 1)),
                            f"{label}: cut_clk[{domain}] missed edges during the refused START")
            self.expect(not self.bus.since(start_edge - 2), f"{label}: bus operations")

            # Bound the check time through irq, which follows one cycle later
            rises = [t // CLOCK_PERIOD_PS for t, _, new in
                     self.env.cut["irq"].changes(edge_time(start_edge)) if new]
            limit = config_check.check_cycles(run, sessions) + 1
            self.expect(rises and rises[0] - start_edge <= limit,
                        f"{label}: irq rose at {rises[:1]}, START at {start_edge}, limit {limit}")
            self.progress(f"{label}: code {code} in session {index}")

        # Fields that the check skips
        for label, session in self.passing_cases():
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
            await self.memory_run(Globals(sessions=1, irq_en=regs.STICKY_MASK), [session], label)
