# Top-level tests

import json
import os
import random
import zlib
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly
from pyuvm import ConfigDB

from dv.common.runner import build_root
from dv.model import config_check, regs, solver, timeline
from dv.model.adapters import RefCutAdapter, SweepCutAdapter
from dv.model.cut_sim import SweepCutModel
from dv.model.lbist_model import ABORT_SOURCES, LbistModel, XInMisrError
from dv.model.regs import Globals, Session
from dv.top.builds import BUILDS, X_HELD
from dv.top.checked_test import CheckedTest
from dv.top.run_check import RunChecker, RunPlan, SessionPlan, locate
from dv.top.tb_env import (
    CLOCK_PERIOD_PS,
    HALF_PERIOD_PS,
    HANDSHAKE_LIMIT,
    ApbAccessSeq,
    ApbItem,
    BdfEnv,
    current_cycle,
    edge_time,
    four_state,
    read_value,
    wait_cycles,
    wait_until,
)

SIM_TIMEOUT_MS = 60
POLL_CYCLES = 64
UNMAPPED_SAMPLES = 48
MEASUREMENT_TITLE = "Pattern timing measurements"

# kyupy models of the reference CUT, shared by the tests of one simulation
REFERENCE_CUTS = {}


def write_measurements(key, lines):
    """Store one section of the measurement report and rebuild the report from every section.

    Each build runs in its own simulator process, so every section has its own file and
    both files are replaced in one rename.
    """
    folder = build_root() / "top"
    sections = folder / "measurements"
    sections.mkdir(parents=True, exist_ok=True)
    replace_file(sections / f"{key}.rst", "\n".join(lines) + "\n")
    parts = sorted(sections.glob("*.rst"), key=lambda part: (part.stem != "timing", part.stem))
    body = "\n".join(part.read_text() for part in parts)
    path = folder / "measurements.rst"
    replace_file(path, f"{MEASUREMENT_TITLE}\n{'=' * len(MEASUREMENT_TITLE)}\n\n{body}")
    return path


def replace_file(path, text):
    temporary = path.with_name(f".{path.name}.{os.getpid()}")
    temporary.write_text(text)
    os.replace(temporary, path)


class BdfTest(CheckedTest):
    """Brings the block out of reset and runs the scenario of a subclass."""

    def build_phase(self):
        super().build_phase()
        self.build = BUILDS[cocotb.plusargs["bdf_build"]]
        self.params = self.build.params()
        ConfigDB().set(None, "*", "PARAMS", self.params)
        self.env = BdfEnv("env", self)
        p = self.params
        if self.build.ref_cut:
            self.cut_model = self.reference_cut()
        else:
            sweep = SweepCutModel(p["NUM_CHAINS"], p["MAX_CHAIN_LEN"], p["NUM_DOMAINS"],
                                  p["NUM_TP_CTRL"], p["NUM_TP_OBS"], self.build.cut_unequal,
                                  self.build.cut_x_cell)
            self.cut_model = SweepCutAdapter(sweep)
        self.model = LbistModel({**p, **self.cut_model.model_params()})
        self.rng = random.Random(zlib.crc32(type(self).__name__.encode()))
        self.checker = None
        self.mapped_cache = None

    def connect_phase(self):
        self.checker = RunChecker(self.env.cut, self.params)

    async def run_phase(self):
        self.raise_objection()
        await self.env.bring_up()
        self.progress(f"{type(self).__name__} on the {self.build.name} build")
        await self.scenario()
        self.progress(f"{type(self).__name__} finished with {len(self.failures)} failures")
        self.drop_objection()

    async def scenario(self):
        raise NotImplementedError

    def reference_cut(self):
        """kyupy model of the reference CUT, its X cells X unless the testbench holds x_src."""
        x_src = self.build.x_seed & 0xFF if self.build.x_mode == X_HELD else None
        key = (x_src, self.build.name)
        if key not in REFERENCE_CUTS:
            REFERENCE_CUTS[key] = RefCutAdapter(x_src=x_src, batch=256)
        adapter = REFERENCE_CUTS[key]
        for name, value in adapter.model_params().items():
            if name in self.params and self.params[name] != value:
                raise ValueError(f"the reference CUT needs {name} = {value}, the {self.build.name} "
                                 f"build has {self.params[name]}")
        return adapter

    # Configuration

    @property
    def regs(self):
        return self.env.regs

    @property
    def mirror(self):
        return self.env.scoreboard.mirror

    def all_domains(self):
        return (1 << self.params["NUM_DOMAINS"]) - 1

    def random_seeds(self):
        width = self.params["PRPG_WIDTH"]
        return [self.rng.getrandbits(width) | 1 for _ in range(self.params["NUM_SEEDS"])]

    def tp_value(self, kind):
        return self.rng.getrandbits(max(1, self.params[kind]))

    def session(self, **fields):
        """A BIST session on every domain with one pulse each, changed by fields."""
        values = dict(domains=self.all_domains(), patterns=3, tp_ctrl=self.tp_value("NUM_TP_CTRL"),
                      tp_obs=self.tp_value("NUM_TP_OBS"))
        values.update(fields)
        return Session(**values)

    def x_position(self):
        """(chain, unload slice) of the X cell of the sweep CUT."""
        sweep = self.cut_model.sweep
        chain = int(sweep.cell_chain[sweep.x_index])
        cell = int(sweep.cell_position[sweep.x_index])
        return chain, solver.unload_slice_of_cell(chain, cell, sweep.chain_lengths)

    def with_goldens(self, run, sessions):
        run.goldens = self.model.goldens_for(run, sessions, self.cut_model)
        return run

    async def program(self, run, sessions):
        writes = regs.global_writes(run, self.params)
        for index, session in enumerate(sessions[:self.params["NUM_SESSIONS"]]):
            writes += regs.session_writes(session, index, self.params)
        await self.regs.write_all(writes)

    # Run control

    async def start(self):
        transfer = await self.regs.write(regs.CTRL, regs.START_KEY)
        self.expect(not transfer.pslverr, "START was refused")
        self.env.scoreboard.mode = "busy"
        return transfer.complete_edge

    async def access_edges(self):
        """Edges from the setup edge that an APB access is given to the edge at which it
        completes, measured with a read of STATUS."""
        first = current_cycle() + 2
        calibration = await self.regs.access(False, regs.STATUS, at_edge=first)
        return calibration.complete_edge - first

    async def abort_taken_at(self, edge, access_edges, label):
        """Write the ABORT key so that the register file takes it at edge, one edge before
        its transfer completes, and return the edge at which it was taken."""
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY,
                                         at_edge=edge - access_edges + 1)
        taken = transfer.complete_edge - 1
        self.expect(taken == edge and not transfer.pslverr,
                    f"{label}: the key was taken at {taken}, planned {edge}, "
                    f"PSLVERR {transfer.pslverr}")
        return taken

    def run_cycles(self, run, sessions):
        """Generous bound on the cycles of a run."""
        total = 200 + 8 * run.sessions
        for session in sessions[:run.sessions]:
            load_timeline = timeline.LoadTimeline.for_session(run, session, self.params)
            total += (session.patterns + 2) * load_timeline.period + 64
        return total

    async def wait_idle(self, limit_cycles):
        """Poll STATUS outside test mode until busy falls."""
        deadline = current_cycle() + limit_cycles
        cut = self.env.cut
        while True:
            if not cut["cut_test_mode"].value:
                status = await self.regs.read(regs.STATUS)
                if not status & regs.STATUS_BUSY:
                    return current_cycle()
            if current_cycle() > deadline:
                raise AssertionError(f"the block is still busy after {limit_cycles} cycles")
            await wait_cycles(POLL_CYCLES)

    async def wait_test_mode(self, after_edge, limit_cycles=2000):
        """Edge at which cut_test_mode rose after after_edge."""
        log = self.env.cut["cut_test_mode"]
        deadline = current_cycle() + limit_cycles
        while True:
            rises = [t for t, _, new in log.changes(edge_time(after_edge)) if new]
            if rises:
                return rises[0] // CLOCK_PERIOD_PS
            if current_cycle() > deadline:
                raise AssertionError(f"test mode did not rise within {limit_cycles} cycles")
            await wait_cycles(1)

    async def next_pulse(self, after_edge, limit_cycles=200000):
        """First cut_clk pulse of any domain after after_edge."""
        log = self.env.cut["cut_clk"]
        deadline = current_cycle() + limit_cycles
        while True:
            for time_ps, old, new in log.changes(edge_time(after_edge + 1)):
                if new & ~old:
                    return time_ps // CLOCK_PERIOD_PS
            if current_cycle() > deadline:
                raise AssertionError(f"no cut_clk pulse within {limit_cycles} cycles")
            await wait_cycles(4)

    def plan(self, run, sessions, result, start_edge, abort=None, **flags):
        """Timeline plan of the sessions a run starts; abort is (session, last_load, window)."""
        plans = []
        for index in range(run.sessions if flags.get("entered", True) else 0):
            load_timeline = timeline.LoadTimeline.for_session(run, sessions[index], self.params)
            session_plan = SessionPlan(index, sessions[index], load_timeline)
            plans.append(session_plan)
            if abort is not None and abort[0] == index:
                session_plan.last_load, session_plan.last_window = abort[1], abort[2]
                break
        return RunPlan(run, plans, result, start_edge, aborted=abort is not None, **flags)

    async def finish(self, plan, label):
        """Check a finished run against the model and read every result back."""
        report = self.checker.check(plan, current_cycle())
        await self.check_results(plan, report, label)
        self.progress(f"{label}: {len(report.errors)} timeline errors, "
                      f"{report.slices_checked} load slices and {report.unload_bits_checked} "
                      f"unload bits compared, sticky {self.mirror.sticky:#x}")
        return report

    async def check_results(self, plan, report, label):
        """Report the checker's errors, apply the run to the register mirror, read every
        result back and compare irq."""
        for message in report.errors:
            self.fail(f"{label}: {message}")
        self.mirror.apply_run(plan.result, config_error=not plan.entered)
        self.env.scoreboard.mode = "idle"
        await self.read_results()
        await wait_cycles(2)
        irq_en = self.mirror.value(regs.IRQ_EN)[0]
        expected_irq = int(bool(self.mirror.sticky & irq_en))
        self.expect(self.env.cut["irq"].value == expected_irq,
                    f"{label}: irq is {self.env.cut['irq'].value}, expected {expected_irq}")

    async def run_refused(self, run, sessions, result, label, make_plan):
        """Start a configuration that the check refuses, check it as a run that never enters
        and clear the sticky bits."""
        await self.program(run, sessions)
        start_edge = await self.start()
        await self.wait_idle(400)
        await self.finish(make_plan(run, sessions, result, start_edge, entered=False), label)

        # Bound the check time through irq, which follows one cycle later
        rises = [t // CLOCK_PERIOD_PS for t, _, new in
                 self.env.cut["irq"].changes(edge_time(start_edge)) if new]
        limit = config_check.check_cycles(run, sessions) + 1
        self.expect(rises and rises[0] - start_edge <= limit,
                    f"{label}: irq rose at {rises[:1]}, START at {start_edge}, limit {limit}")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        self.progress(f"{label}: code {result.error_code} in session {result.error_session}, "
                      f"check done in {rises[0] - start_edge if rises else '-'} cycles")

    async def read_results(self):
        for addr in (regs.STATUS, regs.STICKY, regs.ERROR_INFO):
            await self.regs.read(addr)
        for session in range(self.params["NUM_SESSIONS"]):
            for word in range(8):
                await self.regs.read(regs.result_address(session, 4 * word))
        for memory in range(self.params["NUM_MEMS"]):
            for word in range(regs.MEM_WINDOW_WORDS):
                await self.regs.read(regs.mem_window_address(memory, 4 * word))

    async def run_and_check(self, run, sessions, label, **flags):
        """Program, start and check one run that goes to its end."""
        result = self.model.run(run, sessions, self.cut_model)
        await self.program(run, sessions)
        start_edge = await self.start()
        self.progress(f"{label}: started at edge {start_edge}")
        await self.wait_idle(self.run_cycles(run, sessions))
        entered = not result.error_code
        plan = self.plan(run, sessions, result, start_edge, entered=entered, **flags)
        report = await self.finish(plan, label)
        return result, report

    def mapped_addresses(self):
        """Every mapped word address, in address order."""
        p = self.params
        candidates = list(range(0, regs.SESSION_BASE, 4))
        candidates += [regs.SESSION_BASE + regs.SESSION_STRIDE * s + offset
                       for s in range(p["NUM_SESSIONS"]) for offset in range(0, 0x40, 4)]
        candidates += [regs.result_address(s, offset)
                       for s in range(p["NUM_SESSIONS"]) for offset in range(0, 0x20, 4)]
        candidates += range(regs.SEED_BASE, regs.SEED_BASE + 8 * p["NUM_SEEDS"], 4)
        candidates += range(regs.STATIC_MASK_BASE,
                            regs.STATIC_MASK_BASE + 4 * ((p["NUM_CHAINS"] + 31) // 32), 4)
        candidates += [regs.TP_CTRL_BASE + regs.TP_STRIDE * s + offset
                       for s in range(p["NUM_SESSIONS"]) for offset in range(0, 0x40, 4)]
        candidates += range(regs.GOLDEN_BASE, regs.GOLDEN_BASE + 8 * p["GOLDEN_DEPTH"], 4)
        candidates += range(regs.MEM_BASE, regs.mem_window_address(p["NUM_MEMS"]), 4)
        return [addr for addr in candidates if regs.lookup(addr, p) is not None]

    def unmapped_addresses(self):
        """Window ends and reserved words, then a fixed random sample."""
        p = self.params
        edges = [0x14, 0x18, 0x1C, 0x3C, 0x48, 0x3FC,
                 regs.SESSION_BASE + 0x38, regs.SESSION_BASE + 0x3C,
                 regs.SESSION_BASE + regs.SESSION_STRIDE * p["NUM_SESSIONS"],
                 regs.result_address(p["NUM_SESSIONS"]),
                 regs.SEED_BASE + 8 * p["NUM_SEEDS"],
                 regs.STATIC_MASK_BASE + 4 * ((p["NUM_CHAINS"] + 31) // 32),
                 regs.TP_CTRL_BASE + regs.TP_STRIDE * p["NUM_SESSIONS"],
                 regs.GOLDEN_BASE + 8 * p["GOLDEN_DEPTH"],
                 regs.mem_window_address(p["NUM_MEMS"]), 0xFFFC]
        sample = [self.rng.randrange(0, 0x10000, 4) for _ in range(4 * UNMAPPED_SAMPLES)]
        result = [addr for addr in edges if addr < 0x10000 and regs.lookup(addr, p) is None]
        result += [addr for addr in sample if regs.lookup(addr, p) is None][:UNMAPPED_SAMPLES]
        return result

    async def read_everything(self):
        for addr in self.mapped_addresses():
            await self.regs.read(addr)

    async def random_access(self):
        choice = self.rng.random()
        mapped = self.mapped_addresses_cached()
        if choice < 0.15:
            data, strobe = self.rng.choice([
                (regs.START_KEY, 0xF), (regs.ABORT_KEY, self.rng.choice([0x7, 0xB, 0xD, 0xE, 0x1])),
                (regs.ABORT_KEY ^ (1 << self.rng.randrange(32)), 0xF),
                (self.rng.getrandbits(32), 0xF)])
            await self.regs.write(regs.CTRL, data, strb=strobe)
        elif choice < 0.25:
            await self.regs.write(regs.STICKY, 0xFFFFFFFF, strb=self.rng.randrange(16))
        elif choice < 0.6:
            addr = self.rng.choice(mapped)
            await self.regs.write(addr, self.rng.getrandbits(32), strb=self.rng.randrange(16))
        elif choice < 0.7:
            await self.regs.write(self.rng.randrange(0, 0x10000, 4), self.rng.getrandbits(32),
                                  strb=self.rng.randrange(16))
        elif choice < 0.95:
            await self.regs.read(self.rng.choice(mapped))
        else:
            await self.regs.read(self.rng.randrange(0, 0x10000, 4))

    def mapped_addresses_cached(self):
        if self.mapped_cache is None:
            self.mapped_cache = self.mapped_addresses()
        return self.mapped_cache


# Register access


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class RegisterAccessTest(BdfTest):
    """Reset values, RW bits, errors, strobes, keys, sticky bits and irq."""

    async def scenario(self):
        p = self.params
        mapped = self.mapped_addresses()
        unmapped = self.unmapped_addresses()

        # Read reset values and probe unmapped words
        await self.read_everything()
        for addr in unmapped:
            await self.regs.read(addr)
        self.progress(f"read {len(mapped)} mapped and {len(unmapped)} unmapped words after reset")

        # Walk the RW bits of every writable word
        writable = [addr for addr in mapped
                    if regs.lookup(addr, p).access == regs.RW]
        for pattern in (0xFFFFFFFF, 0x5A5AA5A5, 0x00000000):
            for addr in writable:
                await self.regs.write(addr, pattern)
                await self.regs.read(addr)
        for addr in writable:
            await self.regs.write(addr, self.rng.getrandbits(32))
        await self.read_everything()
        self.progress(f"walked {len(writable)} RW words")

        # Merge bytes under every strobe pattern
        targets = [regs.RUN_CFG, regs.SHIFT_CFG, regs.TIMEOUT,
                   regs.SESSION_BASE + regs.PULSE_START, regs.GOLDEN_BASE]
        for addr in targets:
            for strobe in range(16):
                await self.regs.write(addr, self.rng.getrandbits(32), strb=strobe)
                await self.regs.read(addr)
        self.progress("merged bytes under all 16 strobe patterns")

        # Refuse writes to read-only and unmapped words
        read_only = [addr for addr in mapped if regs.lookup(addr, p).access == regs.RO]
        for addr in read_only + unmapped:
            await self.regs.write(addr, self.rng.getrandbits(32), strb=self.rng.randrange(16))
        await self.read_everything()
        self.progress(f"refused writes to {len(read_only)} read-only and {len(unmapped)} "
                      "unmapped words")

        # Check the command keys while idle
        await self.regs.read(regs.CTRL)
        for data, strobe in ((0x12345678, 0xF), (regs.START_KEY ^ 1, 0xF), (regs.START_KEY, 0x7),
                             (regs.ABORT_KEY, 0xE), (regs.ABORT_KEY, 0xF)):
            await self.regs.write(regs.CTRL, data, strb=strobe)
        await self.regs.read(regs.STATUS)
        await self.regs.read(regs.STICKY)
        self.progress("CTRL refused every word but a key and took ABORT while idle as a no-op")

        # Raise a configuration error and follow it on irq
        await self.regs.write(regs.IRQ_EN, 0)
        await self.regs.write(regs.RUN_CFG, 0)
        start_edge = await self.start()
        await self.wait_idle(400)
        result = self.model.run(Globals(sessions=0), [], self.cut_model)
        await self.finish(self.plan(Globals(sessions=0), [], result, start_edge, entered=False),
                          "error run")
        write = await self.regs.write(regs.IRQ_EN, regs.STICKY_CONFIG_ERROR)
        await wait_cycles(3)
        self.check_irq_edge(write, True, "IRQ_EN write")

        # Clear the sticky bit only through its own byte
        await self.regs.write(regs.STICKY, 0xFFFFFFFF, strb=0xE)
        await self.regs.read(regs.STICKY)
        write = await self.regs.write(regs.STICKY, regs.STICKY_CONFIG_ERROR, strb=0x1)
        await wait_cycles(3)
        self.check_irq_edge(write, False, "STICKY clear")
        await self.regs.read(regs.STICKY)
        self.progress("sticky bit cleared by W1C and irq followed one cycle later")

        # Access in the first cycle after reset
        for write_first in (False, True):
            release = await self.pulse_reset(4)
            if write_first:
                await self.regs.write(regs.TIMEOUT, 0x00ABCDEF, at_edge=release + 2)
                await self.regs.read(regs.TIMEOUT)
            else:
                await self.regs.read(regs.ID, at_edge=release + 2)
        await self.read_everything()
        self.progress("accesses in the first cycle after rst_n completed normally")

    def check_irq_edge(self, write, level, label):
        """irq changes one cycle after the write takes effect, somewhere in its access phase."""
        changes = self.env.cut["irq"].changes(edge_time(write.setup_edge))
        edges = [(t // CLOCK_PERIOD_PS, new) for t, _, new in changes]
        earliest, latest = write.setup_edge + 2, write.complete_edge + 1
        self.expect(len(edges) >= 1 and edges[0][1] == int(level)
                    and earliest <= edges[0][0] <= latest,
                    f"{label}: irq changes {edges[:3]}, expected {int(level)} between edges "
                    f"{earliest} and {latest}")

    async def pulse_reset(self, cycles):
        """Pulse rst_n low between falling edges and return the edge before its release."""
        dut = cocotb.top
        await wait_cycles(1)
        dut.rst_n.value = 0
        self.mirror.reset()
        await wait_cycles(cycles)
        dut.rst_n.value = 1
        return current_cycle()


# APB access in flight at rst_n


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ApbResetTest(BdfTest):
    """Writes and reads in flight when rst_n falls, each followed at once by another access."""

    RESET_CYCLES = 4
    SETUP, ACCESS = 0, 1
    OLD_TIMEOUT = 0x00ABCDEF
    NEW_TIMEOUT = 0x00123456

    async def scenario(self):
        await self.regs.write(regs.TIMEOUT, self.OLD_TIMEOUT)
        cases = [
            ("TIMEOUT write in its access phase", self.ACCESS,
             ApbItem(write=True, addr=regs.TIMEOUT, data=self.NEW_TIMEOUT),
             ApbItem(write=False, addr=regs.TIMEOUT)),
            ("ID read in its setup phase", self.SETUP, ApbItem(write=False, addr=regs.ID),
             ApbItem(write=False, addr=regs.ID)),
            ("ID read in its access phase", self.ACCESS, ApbItem(write=False, addr=regs.ID),
             ApbItem(write=True, addr=regs.RUN_CFG, data=1)),
            ("START key in its setup phase", self.SETUP,
             ApbItem(write=True, addr=regs.CTRL, data=regs.START_KEY),
             ApbItem(write=False, addr=regs.STATUS)),
        ]
        for label, phase, item, follow in cases:
            refused, next_access = await self.reset_during(item, phase, follow)
            self.progress(f"{label}: refused at edge {refused.complete_edge} with PSLVERR "
                          f"{refused.pslverr}, next access set up at edge {next_access.setup_edge}")
            self.expect(next_access.setup_edge == refused.complete_edge,
                        f"{label}: next access set up at edge {next_access.setup_edge}, not "
                        f"back to back after edge {refused.complete_edge}")

        # Expect no run from the START key and every register at its reset value
        await wait_cycles(64)
        await self.read_everything()
        scoreboard = self.env.scoreboard
        self.expect(len(scoreboard.reset_transfers) == len(cases),
                    f"the scoreboard saw {len(scoreboard.reset_transfers)} accesses in flight at "
                    f"rst_n, expected {len(cases)}")
        self.progress(f"{len(cases)} accesses in flight at rst_n refused and never performed")

    async def reset_during(self, item, phase, follow):
        """Pull rst_n low in the setup or access phase of item, with follow queued behind it."""
        dut = cocotb.top
        setup = current_cycle() + 2
        item.at_edge = setup
        item.follow = [follow]
        access = cocotb.start_soon(ApbAccessSeq("in_flight", [item]).start(self.env.apb.sequencer))
        await wait_until(edge_time(setup + phase) + HALF_PERIOD_PS)
        dut.rst_n.value = 0
        self.mirror.reset()
        await wait_cycles(self.RESET_CYCLES)
        dut.rst_n.value = 1
        await access
        return item.transfer, follow.transfer


# Lock during a run


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class RegisterLockTest(BdfTest):
    """Random traffic to every address during a failing session, then the exact ABORT key."""

    async def scenario(self):
        run = Globals(sessions=2, seeds=self.random_seeds(),
                      irq_en=regs.STICKY_FAIL | regs.STICKY_DONE)
        sessions = [self.session(patterns=8, checkpoint=2),
                    self.session(patterns=6, checkpoint=3, golden_base=4, seed_base=1)]
        self.with_goldens(run, sessions)
        run.goldens[1] ^= 0x4
        await self.program(run, sessions)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        first = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        second = timeline.LoadTimeline.for_session(run, sessions[1], self.params)
        end_of_first = anchor + sessions[0].patterns * first.period + (first.length - 1) * first.div

        # Send random traffic until the second session runs
        count = 0
        while current_cycle() < end_of_first + 8:
            await self.random_access()
            count += 1
        second_anchor = await self.next_pulse(end_of_first)
        self.progress(f"{count} random accesses during the failing session")

        # Abort with the exact key in the middle of load 2
        target = second_anchor + 2 * second.period + second.length * second.div // 2
        while current_cycle() < target - 40:
            await self.random_access()
            count += 1
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=target - 3)
        region, load, margin = locate(transfer.complete_edge, second_anchor, second,
                                      sessions[1].patterns)
        self.expect(region == "shift" and margin >= 3,
                    f"ABORT landed in {region} of load {load}, {margin} cycles from a boundary")
        result = self.model.run(run, sessions, self.cut_model, abort=(1, load, "key"))
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge, abort=(1, load, False))
        await self.finish(plan, "locked run")
        await self.read_everything()
        self.progress(f"{count} random accesses in all, abort after load {load} of session 1")


# BIST runs


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class BistRunTest(BdfTest):
    """Four sessions with goldens from the model, then planted golden mismatches."""

    def sessions(self):
        return [
            self.session(patterns=6, checkpoint=2, pulse_count=[2, 1] + [1] * 6,
                         pulse_start=[0, 1] + [0] * 6),
            self.session(domains=0b10, patterns=5, reseed=2, checkpoint=3, fill=1, seed_base=1,
                         golden_base=3),
            self.session(domains=0b01, patterns=4, reseed=1, fill=4, seed_base=4, golden_base=6,
                         pulse_count=[3, 1] + [1] * 6),
            self.session(patterns=3, checkpoint=1, fill=2, golden_base=8,
                         pulse_count=[1, 4] + [1] * 6, pulse_start=[2, 0] + [0] * 6),
        ]

    async def scenario(self):
        sessions = self.sessions()
        run = Globals(sessions=4, seeds=self.random_seeds(), irq_en=regs.STICKY_DONE,
                      static_mask=0x00010001)
        self.with_goldens(run, sessions)
        result, _ = await self.run_and_check(run, sessions, "passing run", irq_done_only=True)
        self.expect(not result.sticky & regs.STICKY_FAIL, "the model expects a failure")

        # Plant wrong goldens in intervals 1 and 2 of session 0
        good = list(run.goldens)
        run.goldens[1] ^= 1 << 7
        run.goldens[2] ^= 1 << 3
        run.irq_en = regs.STICKY_FAIL
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        result, report = await self.run_and_check(run, sessions, "planted mismatch")
        record = result.records[0]

        # Expect STICKY.fail from the compare at W0 + 2 of the window that closes the interval
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        if report.anchors and report.anchors[0] is not None:
            closing_load = 2 * sessions[0].checkpoint
            compare = report.anchors[0] + closing_load * load_timeline.period + \
                load_timeline.compare()
            rises = [t // CLOCK_PERIOD_PS for t, _, new in
                     self.env.cut["irq"].changes(edge_time(report.on_edge)) if new]
            self.expect(rises[:1] == [compare + 2],
                        f"irq for the failing interval rose at {rises[:1]}, expected {compare + 2} "
                        f"(compare at edge {compare}, sticky one edge later)")
        self.expect(record.fail and record.fail_interval == 1 and record.fail_pattern == 3,
                    f"model record {record} does not name interval 1 and pattern 3")
        self.expect(record.fail_signature == good[1],
                    "the model's failing signature is not the true interval signature")
        self.progress(f"planted mismatch reported interval {record.fail_interval}, pattern "
                      f"{record.fail_pattern}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class FillStreamTest(BdfTest):
    """cut_si slice by slice with fill off and at every hold setting."""

    async def scenario(self):
        sessions_per_run = self.params["NUM_SESSIONS"]
        fills = list(range(5))
        for first in range(0, len(fills), sessions_per_run):
            chosen = fills[first:first + sessions_per_run]
            sessions = [self.session(patterns=2, fill=fill, seed_base=index, golden_base=index)
                        for index, fill in enumerate(chosen)]
            run = Globals(sessions=len(sessions), seeds=self.random_seeds())
            self.with_goldens(run, sessions)
            await self.run_and_check(run, sessions, f"fill {chosen}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class TimingTest(BdfTest):
    """Pattern period, pulse and scan enable edges at DIV 2, 4 and 8."""

    # Runs as DIV select, SE_PRE and SE_POST, the last one with wider scan enable margins
    RUNS = ((0, 1, 1), (1, 1, 1), (2, 1, 1), (2, 3, 2))

    def sessions(self):
        """Session 0 holds the reference pulse program, the others 1 to 4 pulses."""
        domains = self.params["NUM_DOMAINS"]
        reference = self.session(patterns=2, pulse_count=[2] * 8,
                                 pulse_start=[2 * (d % 2) for d in range(8)])
        sessions = [reference]
        for count in range(1, 5):
            pulse_count = [1 + (count + d) % 4 for d in range(8)]
            pulse_start = [(count + 2 * d) % 5 for d in range(8)]
            pulse_count[0] = count
            mask = self.all_domains()
            if count % 2 == 0 and domains > 1:
                mask &= ~(1 << (count // 2 - 1))
            sessions.append(self.session(domains=mask, patterns=2, pulse_count=pulse_count,
                                         pulse_start=pulse_start))
        return sessions

    async def scenario(self):
        domains = self.params["NUM_DOMAINS"]
        rows = []
        gaps = {}
        pending = self.sessions()
        runs = []
        for div_sel, se_pre, se_post in self.RUNS:
            for first in range(0, len(pending), self.params["NUM_SESSIONS"]):
                runs.append((div_sel, se_pre, se_post, pending[first:first + self.params["NUM_SESSIONS"]]))
        for div_sel, se_pre, se_post, chosen in runs:
            sessions = [Session(**{**vars(session), "seed_base": index, "golden_base": index})
                        for index, session in enumerate(chosen)]
            run = Globals(sessions=len(sessions), seeds=self.random_seeds(), div_sel=div_sel,
                          se_pre=se_pre, se_post=se_post)
            self.with_goldens(run, sessions)
            label = f"DIV {regs.DIV_VALUES[div_sel]}, SE_PRE {se_pre}, SE_POST {se_post}"
            _, report = await self.run_and_check(run, sessions, label)
            for index, periods in report.periods.items():
                load_timeline = timeline.LoadTimeline.for_session(run, sessions[index], self.params)
                self.expect(periods == [load_timeline.period],
                            f"{label}, session {index}: periods {periods}, expected "
                            f"{load_timeline.period}")
                if chosen[index] is pending[0] and (se_pre, se_post) == (1, 1):
                    rows.append((load_timeline, periods))
            div = regs.DIV_VALUES[div_sel]
            for d in range(domains):
                gaps.setdefault(div, {}).setdefault(d, set()).update(report.capture_gaps[d])
                self.expect(report.capture_gaps[d] in ([], [1]),
                            f"{label}: capture pulse gaps of domain {d} are "
                            f"{report.capture_gaps[d]} cycles")
        self.write_report(rows, gaps)

    def write_report(self, rows, gaps):
        lines = [f"Build {self.build.name}, chain length {self.params['MAX_CHAIN_LEN']}, clk period "
                 f"{CLOCK_PERIOD_PS / 1000:g} ns, SE_PRE and SE_POST 1, every domain with two "
                 "pulses in slots 0 to 3.", "",
                 ".. list-table::", "   :header-rows: 1", "",
                 "   * - DIV", "     - WN (cycles)", "     - Period (cycles)",
                 "     - Overhead (shift cycles)", "     - Target", "     - Result"]
        for load_timeline, periods in rows:
            period = periods[0] if len(periods) == 1 else None
            shift = None if period is None else \
                (period - load_timeline.length * load_timeline.div) / load_timeline.div
            verdict = "pass" if shift is not None and shift <= 4 else "fail"
            cells = [load_timeline.div, load_timeline.window, period if period else periods,
                     f"{shift:.2f}" if shift is not None else "-", "at most 4", verdict]
            lines += [f"   * - {cells[0]}"] + [f"     - {cell}" for cell in cells[1:]]
            self.expect(verdict == "pass", f"DIV {load_timeline.div}: pattern overhead {shift} "
                        "shift cycles is over the target of 4")
        lines += ["", "Intervals between consecutive capture pulses of one window, over every "
                  "pulse program of the test:", "",
                  ".. list-table::", "   :header-rows: 1", "", "   * - DIV", "     - Domain",
                  "     - Launch to capture (ns)", "     - Result"]
        for div, per_domain in sorted(gaps.items()):
            for domain, values in sorted(per_domain.items()):
                values = sorted(values)
                nanoseconds = ", ".join(f"{v * CLOCK_PERIOD_PS / 1000:g}" for v in values)
                verdict = "pass" if values == [1] else ("no pulse pair" if not values else "fail")
                lines += [f"   * - {div}", f"     - {domain}", f"     - {nanoseconds or '-'}",
                          f"     - {verdict}"]
        key = "timing" if self.build.name == "small" else f"timing_{self.build.name}"
        path = write_measurements(key, lines)
        self.progress(f"wrote {path}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ReseedCheckpointTest(BdfTest):
    """Reseed and interval end in one window, K not dividing N, R = 1."""

    async def scenario(self):
        sessions = [
            self.session(patterns=6, reseed=2, checkpoint=2),
            self.session(patterns=7, reseed=3, checkpoint=3, seed_base=3, golden_base=3),
            self.session(patterns=3, reseed=1, checkpoint=1, seed_base=5, golden_base=6),
            self.session(patterns=5, reseed=5, checkpoint=4, golden_base=9, fill=3),
        ]
        run = Globals(sessions=4, seeds=self.random_seeds(), div_sel=1)
        self.with_goldens(run, sessions)
        await self.run_and_check(run, sessions, "reseed and checkpoint")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StaticMaskTest(BdfTest):
    """Every chain statically masked, then every other chain."""

    async def scenario(self):
        chains = (1 << self.params["NUM_CHAINS"]) - 1
        for label, mask in (("all chains masked", chains),
                            ("odd chains masked", chains & 0xAAAAAAAAAAAAAAAA)):
            sessions = [self.session(patterns=3, checkpoint=1)]
            run = Globals(sessions=1, seeds=self.random_seeds(), static_mask=mask)
            self.with_goldens(run, sessions)
            result, _ = await self.run_and_check(run, sessions, label)
            if mask == chains:
                self.expect(all(signature == 0 for signature in result.sessions[0].signatures),
                            "the model gives a non-zero signature with every chain masked")


# Dynamic masking


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class DynamicMaskTest(BdfTest):
    """The X cell masked through the X slice list and a solved mask seed, static mask clear."""

    def check_mask(self, result, sessions, mask_solver, static_mask):
        """Masked chains in the model trace against sel(c, t) from the solver's matrices."""
        C, L = self.params["NUM_CHAINS"], self.params["MAX_CHAIN_LEN"]
        static = [bool((static_mask >> c) & 1) for c in range(C)]
        kept = 0
        for session, outcome in zip(sessions, result.sessions):
            seed = [(session.mask_seed >> i) & 1 for i in range(self.params["PRPG_WIDTH"])]
            masks = outcome.trace.unload_masks
            listed = set(session.valid_xslices()) if session.dynamic_masking else set()
            for t in range(L):
                for c in range(C):
                    select = t in listed and int(mask_solver.select_row(c, t) @ seed) % 2 == 1
                    expected = static[c] or select
                    kept += t in listed and not expected
                    if not all(bool(row[t, c]) == expected for row in masks[1:]):
                        self.fail(f"session {outcome.index}: model masks chain {c} in slice {t} "
                                  f"as {bool(masks[1, t, c])}, expected {expected}")
                        return kept
        return kept

    async def scenario(self):
        if not self.expect(self.build.cut_x_cell, "this test needs a build with an X cell"):
            return
        p = self.params
        L = p["MAX_CHAIN_LEN"]
        x_chain, x_slice = self.x_position()
        mask_solver = solver.MaskSolver(p)
        rng = np.random.default_rng(self.rng.getrandbits(32))
        self.progress(f"X cell in chain {x_chain}, unload slice {x_slice}")

        # Keep chains 0 to 7 in the X slice, and select chains 0 to 15 in slice 17
        listed = [[x_slice, 3, L // 4, L - 1], [x_slice, 1, 2, 17, 100, L // 2, L - 2, L - 1]]
        kept = [(c, x_slice) for c in range(8) if c != x_chain]
        selected = [(c, 17) for c in range(16) if c != x_chain]
        seeds = [mask_solver.seed([(x_chain, x_slice)], listed[0], kept, rng),
                 mask_solver.seed([(x_chain, x_slice)] + selected, listed[1], (), rng)]
        sessions = [
            self.session(patterns=6, checkpoint=2, dynamic_masking=1, xslices=listed[0],
                         mask_seed=seeds[0]),
            self.session(patterns=4, checkpoint=1, reseed=2, fill=2, seed_base=1, golden_base=3,
                         dynamic_masking=1, xslices=listed[1], mask_seed=seeds[1],
                         pulse_count=[2, 1] + [1] * 6, pulse_start=[0, 1] + [0] * 6),
        ]
        run = Globals(sessions=2, seeds=self.random_seeds(), static_mask=0,
                      irq_en=regs.STICKY_DONE | regs.STICKY_FAIL)
        self.with_goldens(run, sessions)
        self.progress(f"mask seeds {seeds[0]:#x} and {seeds[1]:#x}, X slices {listed}")
        result, _ = await self.run_and_check(run, sessions, "solved mask seeds")
        kept_bits = self.check_mask(result, sessions, mask_solver, run.static_mask)
        self.expect(kept_bits > 0, "no chain stays unmasked in a listed slice")
        self.expect(not result.sticky & regs.STICKY_FAIL, "the model expects a failure")
        self.progress(f"{kept_bits} chain slices stay unmasked in listed slices")

        # Turn masking off, then combine the static and dynamic masks
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        static_mask = 1 << x_chain
        every_chain = mask_solver.seed([(c, 0) for c in range(p["NUM_CHAINS"])], [0])
        sessions = [
            self.session(patterns=3, checkpoint=1, xslices=[0, x_slice, L - 1],
                         mask_seed=every_chain),
            self.session(patterns=3, seed_base=1, golden_base=3, dynamic_masking=1,
                         xslices=[0, 7], mask_seed=every_chain),
        ]
        run = Globals(sessions=2, seeds=self.random_seeds(), static_mask=static_mask,
                      irq_en=regs.STICKY_DONE | regs.STICKY_FAIL)
        self.with_goldens(run, sessions)
        result, _ = await self.run_and_check(run, sessions, "masking off, then static and dynamic")
        self.check_mask(result, sessions, mask_solver, static_mask)

        # Expect the model to flag the X under a wrong seed or list
        wrong = mask_solver.seed([], listed[0], [(x_chain, x_slice)], rng)
        unlisted = [t for t in listed[0] if t != x_slice]
        for label, fields in (("wrong mask seed", dict(mask_seed=wrong)),
                              ("X slice not listed", dict(xslices=unlisted))):
            session = self.session(patterns=3, dynamic_masking=1, xslices=listed[0],
                                   mask_seed=seeds[0])
            for name, value in fields.items():
                setattr(session, name, value)
            try:
                self.model.run(Globals(sessions=1, seeds=self.random_seeds()), [session],
                               self.cut_model, compare=False)
                self.fail(f"{label}: the model does not flag the X")
            except XInMisrError as error:
                self.expect((error.chain, error.slice_index) == (x_chain, x_slice),
                            f"{label}: the model flags {error}, expected chain {x_chain} slice "
                            f"{x_slice}")
                self.progress(f"{label}: {error}")


# Top-up sessions


@dataclass
class TopUpCase:
    """A top-up session with the cube and solution behind each of its patterns."""

    session: Session
    cubes: list = field(default_factory=list)
    solutions: list = field(default_factory=list)
    x_cells: list = field(default_factory=list)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class TopUpTest(BdfTest):
    """Solved random cubes through the channels at every DIV, and per-pattern masks of the X cell."""

    CARE_BITS = 96
    SOLVE_ATTEMPTS = 8
    OVERHEAD_TARGET = 4

    # Pulse programs of two and four capture slots
    TWO_SLOTS = dict(pulse_count=[2, 1] + [1] * 6, pulse_start=[0, 1] + [0] * 6)
    FOUR_SLOTS = dict(pulse_count=[2] * 8, pulse_start=[2 * (d % 2) for d in range(8)])

    def build_phase(self):
        super().build_phase()
        self.chain_params = {**self.params, **self.cut_model.model_params()}
        self.chain_lengths = [int(length) for length in self.chain_params["chain_lengths"]]
        self.np_rng = np.random.default_rng(self.rng.getrandbits(32))
        self.solvers = {}
        self.overhead_rows = []

    async def scenario(self):
        if self.build.cut_x_cell:
            await self.x_mask_runs()
        else:
            await self.div_runs()
            self.write_overhead()

    # Cubes and channel words

    def topup_solver(self, init, div):
        key = timeline.init_eff(init, self.params["PRPG_WIDTH"], self.params["NUM_CHANNELS"], div)
        if key not in self.solvers:
            self.solvers[key] = solver.TopUpSolver(self.chain_params, init, div)
        return self.solvers[key]

    def random_cube(self, count):
        """Care bits (chain, cell, value) on distinct cells."""
        cells = {}
        while len(cells) < count:
            chain = int(self.np_rng.integers(self.params["NUM_CHAINS"]))
            cell = int(self.np_rng.integers(self.chain_lengths[chain]))
            cells[(chain, cell)] = int(self.np_rng.integers(2))
        return [(chain, cell, value) for (chain, cell), value in cells.items()]

    def solve_pattern(self, topup, x_cells, xslices):
        for _ in range(self.SOLVE_ATTEMPTS):
            cube = self.random_cube(self.CARE_BITS)
            try:
                return cube, topup.solve(care_cells=cube, x_cells=x_cells, xslices=xslices,
                                         rng=self.np_rng)
            except solver.Unsolvable as error:
                self.progress(f"cube refused, drawing another: {error}")
        raise AssertionError(f"{self.SOLVE_ATTEMPTS} random cubes in a row did not solve")

    def topup_case(self, patterns, init=0, x_cells=(), div=2, **fields):
        """A top-up session of solved random cubes, with random words for the filler load."""
        values = dict(mode=regs.MODE_TOPUP, patterns=patterns, init=init, checkpoint=1,
                      dynamic_masking=1)
        values.update(fields)
        case = TopUpCase(self.session(**values), x_cells=list(x_cells))
        topup = self.topup_solver(init, div)
        for _ in range(patterns):
            cube, solution = self.solve_pattern(topup, case.x_cells,
                                                case.session.valid_xslices())
            case.cubes.append(cube)
            case.solutions.append(solution)
        filler = [self.rng.getrandbits(self.params["NUM_CHANNELS"]) for _ in range(topup.num_words)]
        case.session.channel_words = [solution.words for solution in case.solutions] + [filler]
        return case

    # Runs

    async def run_topup(self, run, entries, label):
        """Run BIST sessions and top-up cases with the channel driver armed, then check them."""
        sessions = [entry.session if isinstance(entry, TopUpCase) else entry for entry in entries]
        cases = {index: entry for index, entry in enumerate(entries) if isinstance(entry, TopUpCase)}
        self.with_goldens(run, sessions)
        result = self.model.run(run, sessions, self.cut_model)
        self.check_model(run, result, cases, label)

        # Queue every load's words and start
        loads = [words for index in sorted(cases) for words in cases[index].session.channel_words]
        await self.program(run, sessions)
        channels = self.env.channels
        channels.arm(loads)
        start_edge = await self.start()
        self.progress(f"{label}: started at edge {start_edge} with "
                      f"{sum(len(words) for words in loads)} channel words queued")
        await self.wait_idle(self.run_cycles(run, sessions))
        channels.disarm()
        plan = self.plan(run, sessions, result, start_edge)
        report = await self.finish(plan, label)

        # Check the words taken, the care bits and the pattern periods
        self.expect(not channels.pending and not channels.extra,
                    f"{label}: {channels.pending} channel words left over and "
                    f"{len(channels.extra)} strobes without a word (first at {channels.extra[:3]})")
        self.expect(not result.sticky & regs.STICKY_FAIL, f"{label}: the model expects a failure")
        care_bits = self.check_care_bits(run, report, cases, label)
        self.check_periods(run, report, sessions, label)
        self.progress(f"{label}: {len(channels.taken)} channel words taken, "
                      f"{report.strobes_checked} strobe cycles and {care_bits} care bits compared")
        return result, report

    def check_model(self, run, result, cases, label):
        """Care bits, mask seeds and mask effect in the model against the solver."""
        offsets = np.concatenate([[0], np.cumsum(self.chain_lengths)[:-1]])
        for index, case in cases.items():
            outcome = result.sessions[index]
            trace = outcome.trace
            for pattern, (cube, solution) in enumerate(zip(case.cubes, case.solutions)):
                wrong = [(chain, cell) for chain, cell, value in cube
                         if trace.loaded_states[pattern, offsets[chain] + cell] != value]
                self.expect(not wrong, f"{label}, session {index}, pattern {pattern}: the model "
                            f"loads care bits {wrong[:4]} wrong")
                self.expect(int(trace.mask_seeds[pattern + 1]) == solution.mask_seed,
                            f"{label}, session {index}, pattern {pattern}: model mask seed "
                            f"{int(trace.mask_seeds[pattern + 1]):#x}, solver "
                            f"{solution.mask_seed:#x}")
            masked = int(trace.unload_masks[1:].sum())
            self.progress(f"{label}, session {index}: {masked} chain slices masked over "
                          f"{case.session.patterns} unloads")

            # Expect the signatures to depend on the per-pattern masks
            if not case.session.dynamic_masking:
                continue
            unmasked = Session(**{**vars(case.session), "dynamic_masking": 0})
            try:
                signatures = self.model.simulate_session(index, run, unmasked, self.cut_model,
                                                         compare=False, keep_trace=False).signatures
                self.expect(signatures != outcome.signatures,
                            f"{label}, session {index}: the signatures do not change without "
                            "the per-pattern masks")
            except XInMisrError as error:
                self.expect(bool(case.x_cells), f"{label}, session {index}: unexpected {error}")
                self.expect((error.chain, error.slice_index) in case.x_cells,
                            f"{label}, session {index}: without masks the model flags {error}")

    def check_care_bits(self, run, report, cases, label):
        """Every care bit of every cube on cut_si in the slice that its cell takes."""
        si_log = self.env.cut["cut_si"]
        length, div = self.params["MAX_CHAIN_LEN"], regs.DIV_VALUES[run.div_sel]
        checked = wrong = 0
        for index, case in cases.items():
            anchor = report.anchors[index] if index < len(report.anchors) else None
            if not self.expect(anchor is not None, f"{label}, session {index}: no first pulse"):
                continue
            line = timeline.LoadTimeline.for_session(run, case.session, self.params)
            for pattern, cube in enumerate(case.cubes):
                origin = anchor + pattern * line.period
                for chain, cell, value in cube:
                    t = length - 1 - cell
                    observed = (si_log.before_edge(origin + t * div) >> chain) & 1
                    checked += 1
                    if observed != value:
                        wrong += 1
                        if wrong <= 8:
                            self.fail(f"{label}, session {index}, pattern {pattern}: chain "
                                      f"{chain} cell {cell} (slice {t}) loaded {observed}, "
                                      f"care bit {value}")
        self.expect(not wrong, f"{label}: {wrong} of {checked} care bits wrong on cut_si")
        return checked

    def check_periods(self, run, report, sessions, label):
        """Pattern period of each top-up session against L * DIV + WN."""
        p = self.params
        div = regs.DIV_VALUES[run.div_sel]
        for index, session in enumerate(sessions):
            if session.mode != regs.MODE_TOPUP:
                continue
            nslot = max(session.pulse_start[d] + session.pulse_count[d]
                        for d in session.domain_list())
            init = session.init or min(-(-p["PRPG_WIDTH"] // p["NUM_CHANNELS"]), 4 * div)
            window = max(run.se_pre + nslot + max(run.se_post, div // 2), init)
            period = p["MAX_CHAIN_LEN"] * div + window
            observed = report.periods.get(index)
            self.expect(observed == [period], f"{label}, session {index}: periods {observed}, "
                        f"expected {period} (WN {window}, INIT_eff {init})")
            if not session.init:
                self.overhead_rows.append((div, init, window, observed))

    # Scenarios

    async def div_runs(self):
        """DIV 2, 4 and 8 with default and explicit INIT, after a BIST session at DIV 4."""
        L = self.params["MAX_CHAIN_LEN"]
        runs = [
            (0, [self.topup_case(3, div=2, **self.FOUR_SLOTS),
                 self.topup_case(2, init=6, div=2, checkpoint=0, fill=3, xslices=[5, L // 2],
                                 golden_base=3, **self.TWO_SLOTS)]),
            (1, [self.session(patterns=2, checkpoint=1),
                 self.topup_case(3, div=4, checkpoint=2, golden_base=2, **self.FOUR_SLOTS),
                 self.topup_case(2, init=40, div=4, golden_base=4, **self.TWO_SLOTS)]),
            (2, [self.topup_case(2, div=8, **self.FOUR_SLOTS),
                 self.topup_case(2, init=3, div=8, golden_base=2, **self.TWO_SLOTS)]),
        ]
        for div_sel, entries in runs:
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
            run = Globals(sessions=len(entries), seeds=self.random_seeds(), div_sel=div_sel,
                          irq_en=regs.STICKY_DONE | regs.STICKY_FAIL)
            kinds = [f"INIT {entry.session.init or 'default'}" if isinstance(entry, TopUpCase)
                     else "BIST" for entry in entries]
            await self.run_topup(run, entries,
                                 f"DIV {regs.DIV_VALUES[div_sel]}, {', '.join(kinds)}")

    async def x_mask_runs(self):
        """The X cell masked by solved per-pattern seeds, in a listed slice and outside the list."""
        L = self.params["MAX_CHAIN_LEN"]
        x_cell = self.x_position()
        self.progress(f"X cell in chain {x_cell[0]}, unload slice {x_cell[1]}")
        listed = [x_cell[1], 9, L // 2]
        unlisted = [t for t in (5, L - 2) if t != x_cell[1]]
        entries = [
            self.topup_case(3, x_cells=[x_cell], xslices=listed),
            self.topup_case(3, init=20, x_cells=[x_cell], xslices=unlisted, checkpoint=0,
                            golden_base=3, **self.FOUR_SLOTS),
        ]
        run = Globals(sessions=2, seeds=self.random_seeds(), static_mask=0,
                      irq_en=regs.STICKY_DONE | regs.STICKY_FAIL)
        await self.run_topup(run, entries, "X cell under per-pattern masks")

        # Expect the model to flag the X when the listed seeds meet an unlisted slice
        session = Session(**{**vars(entries[0].session), "xslices": unlisted})
        try:
            self.model.simulate_session(0, run, session, self.cut_model, compare=False)
            self.fail("words solved for a listed X slice still mask the X outside the list")
        except XInMisrError as error:
            self.expect((error.chain, error.slice_index) == x_cell,
                        f"the model flags {error}, expected the X cell {x_cell}")
            self.progress(f"X slice not listed: {error}")

    # Measurement

    def write_overhead(self):
        p = self.params
        title = f"Top-up sessions on the {self.build.name} build"
        lines = [title, "-" * len(title), "",
                 f"{p['NUM_CHAINS']} chains of {p['MAX_CHAIN_LEN']} cells, {p['NUM_CHANNELS']} "
                 f"channels, PRPG_WIDTH {p['PRPG_WIDTH']}, default INIT, SE_PRE and SE_POST 1, "
                 "two pulses per domain in slots 0 to 3.", "",
                 ".. list-table::", "   :header-rows: 1", "",
                 "   * - DIV", "     - INIT_eff", "     - WN (cycles)", "     - Period (cycles)",
                 "     - Overhead (shift cycles)", "     - Target", "     - Result"]
        rows = sorted({(div, init, window, tuple(periods or ()))
                       for div, init, window, periods in self.overhead_rows})
        for div, init, window, periods in rows:
            period = periods[0] if len(periods) == 1 else None
            overhead = None if period is None else \
                (period - p["MAX_CHAIN_LEN"] * div) / div
            verdict = "pass" if overhead is not None and overhead <= self.OVERHEAD_TARGET \
                else "over"
            cells = [div, init, window, period if period else list(periods),
                     f"{overhead:.2f}" if overhead is not None else "-",
                     f"at most {self.OVERHEAD_TARGET}", verdict]
            lines += [f"   * - {cells[0]}"] + [f"     - {cell}" for cell in cells[1:]]
            self.expect(verdict == "pass", f"top-up at DIV {div}: pattern overhead "
                        f"{overhead} shift cycles is over the target of {self.OVERHEAD_TARGET}")
            self.progress(f"top-up at DIV {div}, INIT_eff {init}: period {period}, overhead "
                          f"{overhead} shift cycles")
        divs = {row[0] for row in rows}
        self.expect(divs == {2, 4, 8}, f"top-up overhead measured at DIV {sorted(divs)} only")
        path = write_measurements(f"topup_{self.build.name}", lines)
        self.progress(f"wrote {path}")


# Abort, timeout and handshake


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class AbortTest(BdfTest):
    """ABORT key at the last edges of the configuration check, during shift, during capture,
    between sessions and in the exit handshake."""

    def setup(self, tp_differ=False):
        sessions = [self.session(patterns=4, checkpoint=2, pulse_count=[4, 2] + [1] * 6,
                                 pulse_start=[0, 2] + [0] * 6),
                    self.session(patterns=3, seed_base=1, golden_base=2)]
        if tp_differ:
            sessions[1].tp_ctrl = sessions[0].tp_ctrl ^ 1
        run = Globals(sessions=2, seeds=self.random_seeds(), se_pre=6, se_post=6)
        self.with_goldens(run, sessions)
        return run, sessions

    async def abort_at(self, label, session_index, offset):
        """Abort session_index at an offset from its first shift pulse and check the outcome."""
        run, sessions = self.setup()
        await self.program(run, sessions)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[session_index],
                                                          self.params)
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=anchor + offset - 3)
        region, load, margin = locate(transfer.complete_edge, anchor, load_timeline,
                                      sessions[session_index].patterns)
        self.expect(region in ("shift", "window") and margin >= 1,
                    f"{label}: ABORT landed in {region} of load {load}, margin {margin}")
        result = self.model.run(run, sessions, self.cut_model,
                                abort=(session_index, load, "key"))
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge,
                         abort=(session_index, load, region == "window"))
        await self.finish(plan, label)
        self.progress(f"{label}: accepted at edge {transfer.complete_edge}, {region} of load {load}")
        return region

    async def scenario(self):
        length, div = self.params["MAX_CHAIN_LEN"], 2
        run, sessions = self.setup()
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        period = load_timeline.period

        # Abort at the last edges of the check and the first of the entry
        await self.abort_in_check()

        # Abort in the middle of a load and inside a capture window
        region = await self.abort_at("abort during shift", 0, period + length * div // 2)
        self.expect(region == "shift", "the shift abort missed the load")
        capture = 2 * period + length * div + run.se_pre + 1
        region = await self.abort_at("abort during capture", 0, capture)
        self.expect(region == "window", "the capture abort missed the window")

        # Abort in the lead-in of the second session
        await self.abort_between_sessions()

        # Abort while the exit handshake waits for rst_ack
        await self.abort_in_handshake()

    async def abort_in_check(self):
        """ABORT keys taken at E - 3, E - 2 and E - 1, E being the edge at which a run of
        the same configuration closes its clock gates."""
        run, sessions = self.setup()
        result = self.model.run(run, sessions, self.cut_model)
        await self.program(run, sessions)
        start_edge = await self.start()
        await self.wait_idle(self.run_cycles(run, sessions))
        report = await self.finish(self.plan(run, sessions, result, start_edge),
                                   "run before the aborts in the check")
        self.expect(report.on_edge is not None, "the run before the aborts never entered")
        offset = report.on_edge - 1 - start_edge
        key_edges = await self.access_edges()
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        self.progress(f"gates close at START + {offset}, an access completes {key_edges} "
                      f"edges after its setup edge")

        for step in (-3, -2, -1):
            label = f"ABORT taken at E {step}"
            run, sessions = self.setup()
            await self.program(run, sessions)
            start_edge = await self.start()
            close_edge = start_edge + offset
            taken = await self.abort_taken_at(close_edge + step, key_edges, label)
            idle_edge = await self.wait_idle(self.run_cycles(run, sessions))

            # Compare where the run ended with the edge rule of the check
            expected = timeline.check_abort_outcome(taken, close_edge)
            entered = bool([t for t, _, new in self.env.cut["cut_test_mode"].changes(
                edge_time(start_edge)) if new])
            observed = "entry" if entered else "check"
            self.expect(observed == expected, f"{label}: the run ended in its {observed}, "
                                              f"the specification gives its {expected}")

            # Check the run against the model's outcome for the expected place
            if expected == "check":
                result = self.model.abort_during_check("key")
                plan = self.plan(run, sessions, result, start_edge, entered=False)
                await wait_cycles(2)
                for d in range(self.params["NUM_DOMAINS"]):
                    pulses = self.env.cut.pulses(d, start_edge, idle_edge)
                    missing = sorted(set(range(start_edge, idle_edge + 1)) - set(pulses))
                    self.expect(not missing, f"{label}: cut_clk[{d}] missed the mission pulses "
                                             f"at {missing[:4]} from START at {start_edge}")
            else:
                result = self.model.run(run, sessions, self.cut_model, abort=(0, -1, "key"))
                plan = self.plan(run, sessions, result, start_edge, abort=(0, -1, False))
            report = await self.finish(plan, label)
            if expected == "entry":
                self.expect(report.on_edge == close_edge + 1,
                            f"{label}: test mode rose at {report.on_edge}, expected "
                            f"{close_edge + 1}")
            info = regs.decode_error_info(await self.regs.read(regs.ERROR_INFO))
            self.expect(info["code"] == 0 and info["abort_source"] == ABORT_SOURCES["key"],
                        f"{label}: ERROR_INFO {info}, expected the key as abort source and "
                        "no code")
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
            self.progress(f"{label} (edge {taken}, gates close at {close_edge}): ended in "
                          f"the {observed}")

    async def abort_between_sessions(self):
        run, sessions = self.setup(tp_differ=True)
        await self.program(run, sessions)
        start_edge = await self.start()
        log = self.env.cut["cut_tp_ctrl_en"]
        target = sessions[1].tp_ctrl & ((1 << self.params["NUM_TP_CTRL"]) - 1)
        lead_in = await self.env.cut.wait_for("cut_tp_ctrl_en", lambda value: value == target,
                                              self.run_cycles(run, sessions))
        changes = [t // CLOCK_PERIOD_PS for t, _, new in log.changes(edge_time(start_edge))
                   if new == target]
        lead_in = changes[0] if changes else lead_in
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY)
        second = timeline.LoadTimeline.for_session(run, sessions[1], self.params)
        self.expect(transfer.complete_edge < lead_in + second.window,
                    f"ABORT at edge {transfer.complete_edge} is past the lead-in from {lead_in}")
        result = self.model.run(run, sessions, self.cut_model, abort=(1, -1, "key"))
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge, abort=(1, -1, False))
        await self.finish(plan, "abort between sessions")

    async def abort_in_handshake(self):
        run, sessions = self.setup()
        responder = self.env.reset_controller
        responder.prompt_range = (40, 60)
        result = self.model.run(run, sessions, self.cut_model)
        await self.program(run, sessions)
        start_edge = await self.start()
        request = await self.env.cut.wait_for("rst_req", lambda value: value == 1,
                                              self.run_cycles(run, sessions))
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY)
        self.expect(not transfer.pslverr, "ABORT in the handshake was refused")
        self.expect(self.env.cut["cut_test_mode"].after_edge(transfer.complete_edge) == 1,
                    f"ABORT at edge {transfer.complete_edge} came after the release")
        await self.wait_idle(400)
        responder.prompt_range = (2, 12)
        plan = self.plan(run, sessions, result, start_edge)
        await self.finish(plan, "abort in the exit handshake")
        self.progress(f"ABORT at edge {transfer.complete_edge}, rst_req rose near {request}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class AbortTailTest(BdfTest):
    """ABORT key in the tail of the first of two sessions, after its filler load."""

    async def scenario(self):
        sessions = [self.session(patterns=3, checkpoint=1),
                    self.session(patterns=2, seed_base=1, golden_base=3)]
        run = Globals(sessions=2, seeds=self.random_seeds(),
                      irq_en=regs.STICKY_DONE | regs.STICKY_ABORTED)
        self.with_goldens(run, sessions)
        patterns = sessions[0].patterns
        result = self.model.run(run, sessions, self.cut_model, abort=(0, patterns, "key"))
        await self.program(run, sessions)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)

        # Complete the ABORT write one cycle into the tail that follows the filler load
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        tail = anchor + patterns * load_timeline.period + \
            load_timeline.length * load_timeline.div
        transfer = await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=tail - 2)
        region, load, margin = locate(transfer.complete_edge, anchor, load_timeline, patterns)
        self.expect(region == "tail" and load == patterns,
                    f"ABORT landed in {region} of load {load}, margin {margin}")
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge, abort=(0, patterns, False))
        await self.finish(plan, "abort in the tail")
        record = result.records[0]
        self.expect(record.ran and not record.aborted,
                    f"the model gives {record} for a session that ran to its end")
        self.progress(f"ABORT accepted at edge {transfer.complete_edge}, {region} of load {load}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class TimeoutTest(BdfTest):
    """A run timeout of 1024 cycles aborts at the next pattern boundary."""

    async def scenario(self):
        sessions = [self.session(patterns=5, checkpoint=1)]
        run = Globals(sessions=1, seeds=self.random_seeds(), timeout=1,
                      irq_en=regs.STICKY_TIMEOUT)
        self.with_goldens(run, sessions)
        await self.program(run, sessions)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        expiry = start_edge + 1024 * run.timeout
        region, load, margin = locate(expiry, anchor, load_timeline, sessions[0].patterns)
        self.expect(margin >= 4, f"the timeout lands {margin} cycles from a boundary")
        result = self.model.run(run, sessions, self.cut_model, abort=(0, load, "timeout"))
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge, abort=(0, load, region == "window"))
        await self.finish(plan, "timeout")
        self.progress(f"timeout at edge {expiry} fell in {region} of load {load}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ConfigErrorTest(BdfTest):
    """Every configuration error code, its session and the check time."""

    def cases(self):
        n = self.params["NUM_SESSIONS"]
        seeds, goldens = self.params["NUM_SEEDS"], self.params["GOLDEN_DEPTH"]
        good = dict(patterns=2)
        return [
            ("sessions zero", dict(sessions=0), []),
            ("sessions past the list", dict(sessions=n + 1), []),
            ("DIV select 3", dict(div_sel=3), []),
            ("SE_PRE zero", dict(se_pre=0), []),
            ("SE_POST zero", dict(se_post=0), []),
            ("re-run of a top-up session", {}, [dict(mode=regs.MODE_TOPUP), dict(mode=regs.MODE_RERUN)]),
            ("memory mode 3", {}, [dict(mode=regs.MODE_MEMORY, mbist_mode=3, mem_set=1)]),
            ("no patterns", {}, [good, good, dict(patterns=0)]),
            ("empty domain set", {}, [dict(domains=0)]),
            ("domain past NUM_DOMAINS", {}, [dict(domains=1 << self.params["NUM_DOMAINS"])]),
            ("pulse past slot 15", {}, [good, dict(pulse_start=[14] * 8, pulse_count=[3] * 8)]),
            ("seed table overrun", {}, [dict(seed_base=seeds - 1, reseed=1, patterns=2)]),
            ("golden table overrun", {}, [good, dict(golden_base=goldens - 1, checkpoint=1)]),
            ("fill 5", {}, [dict(fill=5)]),
            ("top-up INIT 100", {}, [dict(mode=regs.MODE_TOPUP, init=100)]),
            ("X slice past the chain", {}, [dict(dynamic_masking=1,
                                                  xslices=[self.params["MAX_CHAIN_LEN"]])]),
            ("two faults in one session", {}, [dict(patterns=0, fill=6)]),
        ]

    async def scenario(self):
        codes = set()
        for label, global_fields, session_fields in self.cases():
            fields = dict(sessions=max(1, len(session_fields)), seeds=self.random_seeds(),
                          irq_en=regs.STICKY_CONFIG_ERROR)
            fields.update(global_fields)
            run = Globals(**fields)
            sessions = [self.session(**changes) for changes in session_fields]
            sessions += [self.session()] * (self.params["NUM_SESSIONS"] - len(sessions))
            result = self.model.run(run, sessions, self.cut_model)
            self.expect(result.error_code != 0, f"{label}: the model finds no error")
            codes.add(result.error_code)
            await self.run_refused(run, sessions, result, label, self.plan)
        missing = set(range(1, 14)) - codes
        self.progress(f"codes raised: {sorted(codes)}")
        self.expect(not missing, f"codes {sorted(missing)} were never raised")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class HandshakeTest(BdfTest):
    """rst_ack late and never."""

    async def scenario(self):
        responder = self.env.reset_controller
        sessions = [self.session(patterns=1)]
        run = Globals(sessions=1, seeds=self.random_seeds(),
                      irq_en=regs.STICKY_HANDSHAKE_TIMEOUT)
        self.with_goldens(run, sessions)

        # Answer late, so bit 5 is set while the block still waits
        responder.mode = "late"
        result = self.model.run(run, sessions, self.cut_model)
        result.sticky |= regs.STICKY_HANDSHAKE_TIMEOUT
        await self.program(run, sessions)
        start_edge = await self.start()
        await self.env.cut.wait_for("rst_req", lambda value: value == 1,
                                    self.run_cycles(run, sessions))
        await wait_cycles(HANDSHAKE_LIMIT + 8)
        self.check_timeout_irq(start_edge)
        status = await self.regs.read(regs.STATUS)
        self.expect(status & regs.STATUS_BUSY and self.env.cut["cut_test_mode"].value == 1,
                    f"STATUS {status:#x} while rst_ack is late, expected busy in test mode")
        await self.wait_idle(400)
        plan = self.plan(run, sessions, result, start_edge)
        await self.finish(plan, "late rst_ack")

        # Never answer, so the block waits until rst_n
        responder.mode = "never"
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        await self.program(run, sessions)
        start_edge = await self.start()
        await self.env.cut.wait_for("rst_req", lambda value: value == 1,
                                    self.run_cycles(run, sessions))
        await wait_cycles(HANDSHAKE_LIMIT + 8)
        self.check_timeout_irq(start_edge)
        sticky = await self.regs.read(regs.STICKY)
        self.expect(sticky & regs.STICKY_HANDSHAKE_TIMEOUT and not sticky & regs.STICKY_DONE,
                    f"STICKY {sticky:#x} while rst_ack never comes")
        await wait_cycles(1000)
        plan = self.plan(run, sessions, result, start_edge, released=False)
        report = self.checker.check(plan, current_cycle())
        for message in report.errors:
            self.fail(f"missing rst_ack: {message}")
        self.expect(self.env.cut["cut_test_mode"].value == 1, "test mode left without rst_ack")

        # Leave through rst_n
        cocotb.top.rst_n.value = 0
        self.mirror.reset()
        self.env.scoreboard.mode = "idle"
        await wait_cycles(4)
        cocotb.top.rst_n.value = 1
        responder.mode = "prompt"
        await wait_cycles(3)
        await self.read_everything()
        self.progress("rst_n took the block out of the stuck handshake")

    def check_timeout_irq(self, after_edge):
        requests = [t // CLOCK_PERIOD_PS for t, _, new in
                    self.env.cut["rst_req"].changes(edge_time(after_edge)) if new]
        if not self.expect(bool(requests), "rst_req never rose"):
            return
        request = requests[0]
        rises = [t // CLOCK_PERIOD_PS for t, _, new in
                 self.env.cut["irq"].changes(edge_time(request)) if new]
        low, high = request + HANDSHAKE_LIMIT - 1, request + HANDSHAKE_LIMIT + 3
        self.expect(rises and low <= rises[0] <= high,
                    f"handshake timeout irq rose at {rises[:1]}, rst_req at {request}, "
                    f"expected {low} to {high}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class MidSessionResetTest(BdfTest):
    """rst_n in the middle of a load, then an access in the first cycle after it."""

    async def scenario(self):
        dut = cocotb.top
        sessions = [self.session(patterns=6)]
        run = Globals(sessions=1, seeds=self.random_seeds(), irq_en=regs.STICKY_MASK)
        self.with_goldens(run, sessions)
        await self.program(run, sessions)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        await wait_until(edge_time(anchor + 2 * load_timeline.period + 37) + HALF_PERIOD_PS)

        # Check that every output takes its reset value at once
        dut.rst_n.value = 0
        await ReadOnly()
        for name in ("cut_se", "cut_si", "cut_test_mode", "cut_tp_ctrl_en", "cut_tp_obs_en",
                     "rst_req", "irq", "chan_out", "chan_strobe", "PREADY", "PSLVERR", "PRDATA"):
            value = read_value(getattr(dut, name))
            self.expect(value == 0, f"{name} is {value:#x} while rst_n is low")
        reset_edge = current_cycle()
        self.mirror.reset()
        self.env.scoreboard.mode = "idle"
        await wait_cycles(6)
        for d in range(self.params["NUM_DOMAINS"]):
            pulses = self.env.cut.pulses(d, reset_edge + 1, reset_edge + 6)
            self.expect(pulses == list(range(reset_edge + 1, reset_edge + 7)),
                        f"cut_clk[{d}] pulsed at {pulses} during reset, expected every edge")
        dut.rst_n.value = 1
        release = current_cycle()

        # Read in the first cycle that the block accepts
        await self.regs.read(regs.STICKY, at_edge=release + 2)
        await self.read_everything()
        self.progress(f"reset at edge {reset_edge}, first access at edge {release + 2}")


# CPU in the CUT


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class CpuInCutTest(BdfTest):
    """With CPU_IN_CUT, APB is blind in test mode and irq stays low."""

    async def scenario(self):
        self.expect(self.params["CPU_IN_CUT"] == 1, "this test needs a CPU_IN_CUT build")
        await self.read_everything()
        run = Globals(sessions=2, seeds=self.random_seeds(),
                      irq_en=regs.STICKY_FAIL | regs.STICKY_DONE | regs.STICKY_ABORTED)
        sessions = [self.session(patterns=6, checkpoint=2),
                    self.session(patterns=4, seed_base=1, golden_base=3)]
        self.with_goldens(run, sessions)
        run.goldens[0] ^= 1
        result = self.model.run(run, sessions, self.cut_model)
        await self.program(run, sessions)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        end = anchor + sum((s.patterns + 1) * timeline.LoadTimeline.for_session(
            run, s, self.params).period for s in sessions) - 40

        # Send random traffic in test mode, keys included
        count = 0
        while current_cycle() < end:
            if count % 7 == 3:
                await self.regs.write(regs.CTRL, regs.ABORT_KEY)
            await self.random_access()
            count += 1
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge)
        report = await self.finish(plan, "run with CPU_IN_CUT")
        release = report.release_edge if report.release_edge is not None else current_cycle()
        irq_changes = self.env.cut["irq"].changes(edge_time(on_edge), edge_time(release) - 1)
        self.expect(not irq_changes and self.env.cut["irq"].before_edge(on_edge) == 0,
                    f"irq changed in test mode: {irq_changes[:3]}")
        await self.read_everything()
        self.progress(f"{count} accesses in test mode, none took effect")


# Other builds


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class BuildSmokeTest(BdfTest):
    """Identity, reset values and one short checked run on any build."""

    async def scenario(self):
        p = self.params
        for addr in (regs.ID, regs.PARAM0, regs.PARAM1, regs.PARAM2, regs.PARAM3,
                     regs.SHIFT_CFG, regs.STATUS, regs.STICKY):
            await self.regs.read(addr)
        domains = self.all_domains()
        if p["NUM_DOMAINS"] > 2:
            domains &= ~(1 << (p["NUM_DOMAINS"] // 2))
        patterns = 12 if p["MAX_CHAIN_LEN"] <= 4 else 2
        checkpoint = 1 if patterns <= p["GOLDEN_DEPTH"] and p["GOLDEN_DEPTH"] > 1 else 0
        pulse_count = [1 + d % 4 for d in range(8)]
        pulse_start = [(3 * d) % 7 for d in range(8)]
        sessions = [self.session(domains=domains, patterns=patterns, checkpoint=checkpoint,
                                 pulse_count=pulse_count, pulse_start=pulse_start,
                                 fill=2 if p["NUM_SEEDS"] > 1 else 0)]

        # Follow with a second session on every domain where the tables have room
        intervals = patterns if checkpoint else 1
        if p["NUM_SESSIONS"] >= 2 and 2 * intervals <= p["GOLDEN_DEPTH"]:
            sessions.append(self.session(patterns=patterns, checkpoint=checkpoint,
                                         golden_base=intervals,
                                         seed_base=min(1, p["NUM_SEEDS"] - 1)))
        static_mask = 0
        if self.build.cut_x_cell:
            static_mask = 1 << (p["NUM_CHAINS"] - 1)
        run = Globals(sessions=len(sessions), seeds=self.random_seeds(),
                      static_mask=static_mask, irq_en=regs.STICKY_DONE)
        self.with_goldens(run, sessions)
        await self.run_and_check(run, sessions, f"{self.build.name} run")

        # Fail one interval on the same run where the build is small enough
        if self.build.single_run:
            return
        run.goldens[0] ^= 1 << (p["MISR_WIDTH"] - 1)
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        result, _ = await self.run_and_check(run, sessions, f"{self.build.name} failing run")
        self.expect(result.records[0].fail, "the model does not fail the planted golden")


# Four-state runs with the reference CUT


class ReferenceCutTest(TopUpTest):
    """Sessions on the reference CUT in its own pulse program, X chains statically masked."""

    LOADED_DOMAINS = 0b0111
    PROGRAM = dict(pulse_count=[3] * 8, pulse_start=[0] * 8)

    def build_phase(self):
        super().build_phase()
        self.x_chains = self.cut_model.x_chains() if self.build.ref_cut else []
        self.static_mask = self.cut_model.static_mask() if self.build.ref_cut else 0

    def session(self, **fields):
        if not self.build.ref_cut:
            return super().session(**fields)
        values = dict(domains=self.LOADED_DOMAINS, tp_ctrl=0xFFFF, tp_obs=0xFFFF, **self.PROGRAM)
        values.update(fields)
        return super().session(**values)

    def x_cells(self):
        """(chain, unload slice) of every X cell of the reference CUT."""
        lengths = self.chain_lengths
        return [(chain, solver.unload_slice_of_cell(chain, cell, lengths))
                for chain, cells in enumerate(self.cut_model.sim.map["x_cells"]) for cell in cells]

    def check_four_state(self):
        return self.expect(four_state() and self.build.ref_cut and self.env.x_monitor is not None,
                           f"{type(self).__name__} needs the reference CUT in a four-state "
                           "simulator")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class FourStateTest(ReferenceCutTest):
    """Real X on the X sources: a BIST and a top-up session sign with no X at the MISR."""

    async def scenario(self):
        if not self.check_four_state():
            return
        monitor = self.env.x_monitor
        self.progress(f"X chains {self.x_chains} statically masked, X cells {self.x_cells()}")
        entries = [
            self.session(patterns=4, reseed=2, checkpoint=2, fill=2),
            self.topup_case(3, checkpoint=1, golden_base=2, init=0),
        ]
        run = Globals(sessions=2, seeds=self.random_seeds(), static_mask=self.static_mask,
                      irq_en=regs.STICKY_DONE | regs.STICKY_FAIL)
        valid_before = monitor.valid_cycles
        unknown_before = monitor.scan_out_unknown_cycles
        await self.run_topup(run, entries, "BIST and top-up with X sources unknown")
        unknown_cycles = monitor.scan_out_unknown_cycles - unknown_before
        self.expect(unknown_cycles > 0, "cut_so never carried X, so the X sources were not X")

        # Expect the MISR to have taken every unload slice with no X or Z
        updates = monitor.valid_cycles - valid_before
        slices = sum(entry.session.patterns if isinstance(entry, TopUpCase) else entry.patterns
                     for entry in entries) * self.params["MAX_CHAIN_LEN"]
        self.expect(updates == slices, f"the X monitor saw {updates} MISR updates, the sessions "
                    f"unload {slices} slices")
        self.expect(not monitor.events, f"the X monitor reported {len(monitor.events)} events, "
                    f"first: {monitor.events[:1]}")
        self.progress(f"X monitor: {updates} MISR updates over {monitor.cycles} cycles, "
                      f"cut_so unknown in {unknown_cycles} cycles, {len(monitor.events)} X or Z "
                      "events")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class UnmaskedXTest(ReferenceCutTest):
    """An X cell left out of the static mask: the X monitor must report it at the MISR input."""

    async def scenario(self):
        if not self.check_four_state():
            return
        monitor = self.env.x_monitor
        dut = cocotb.top
        chain = self.x_chains[0]
        sessions = [self.session(patterns=3, checkpoint=1)]
        run = Globals(sessions=1, seeds=self.random_seeds(),
                      static_mask=self.static_mask & ~(1 << chain))

        # Ask the model where the X reaches the MISR first
        try:
            self.model.run(run, sessions, self.cut_model, compare=False)
            self.fail(f"the model lets chain {chain} through without an X at the MISR")
            return
        except XInMisrError as error:
            expected = error
        self.progress(f"chain {chain} unmasked, model: {expected}")

        # Run with every result ignored, because the signature and the sticky bits turn X
        await self.program(run, sessions)
        start_edge = await self.start()
        self.env.scoreboard.mode = "quiet"
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        limit = current_cycle() + 2 * load_timeline.period
        while not monitor.misr_events() and current_cycle() < limit:
            await wait_cycles(8)
        events = monitor.misr_events()

        # Expect the first event in the stage-2 cycle of the model's slice
        slice_edge = anchor + expected.load * load_timeline.period \
            + expected.slice_index * load_timeline.div - load_timeline.half
        if self.expect(bool(events), f"the X monitor stayed silent for {2 * load_timeline.period} "
                       f"cycles with chain {chain} unmasked"):
            first = events[0]
            self.expect(first.signal == "cmp_misr_in" and first.cycle == slice_edge + 1,
                        f"first X event {first}, expected cmp_misr_in at edge {slice_edge + 1} "
                        f"(unload slice {expected.slice_index} of load {expected.load} sampled "
                        f"at edge {slice_edge})")
            self.progress(f"X monitor fired: {first}, {len(monitor.events)} events in all")

        # Clear the X through rst_n and leave the block known
        dut.rst_n.value = 0
        await wait_cycles(4)
        dut.rst_n.value = 1
        self.mirror.reset()
        self.env.scoreboard.mode = "idle"
        await wait_cycles(3)
        monitor.clear()
        await self.read_everything()
        self.expect(not monitor.events, f"X left after rst_n: {monitor.events[:1]}")


# Long runs


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class LongRunTest(ReferenceCutTest):
    """Two long sessions with reseeds and checkpoints, every interval signature read back
    while the run goes on and compared with the model."""

    POLL_CYCLES = 256

    def long_sessions(self):
        if self.build.ref_cut:
            return [self.session(patterns=128, reseed=32, checkpoint=64),
                    self.session(patterns=128, reseed=32, checkpoint=64, fill=2, seed_base=4,
                                 golden_base=2)]
        return [self.session(patterns=8, reseed=4, checkpoint=4, fill=1),
                self.session(patterns=8, reseed=4, checkpoint=4, seed_base=2, golden_base=2)]

    async def scenario(self):
        sessions = self.long_sessions()
        run = Globals(sessions=len(sessions), seeds=self.random_seeds(),
                      static_mask=self.static_mask, irq_en=regs.STICKY_DONE | regs.STICKY_FAIL)
        label = f"long run of {sum(s.patterns for s in sessions)} patterns"
        self.with_goldens(run, sessions)
        result = self.model.run(run, sessions, self.cut_model)
        self.expect(not result.sticky & regs.STICKY_FAIL, f"{label}: the model expects a failure")
        expected = [list(outcome.signatures) for outcome in result.sessions]
        self.progress(f"{label}: model signatures {[[hex(v) for v in s] for s in expected]}")

        # Follow the intervals as they complete
        await self.program(run, sessions)
        start_edge = await self.start()
        seen = await self.follow_intervals(run, len(sessions))
        plan = self.plan(run, sessions, result, start_edge)
        report = await self.finish(plan, label)

        # Expect every interval of every session, each with the model's signature
        for index, signatures in enumerate(expected):
            observed = seen[index]
            missing = [i for i in range(len(signatures)) if i not in observed]
            self.expect(not missing, f"{label}, session {index}: intervals {missing} were "
                        "never seen in the result record")
            for interval, signature in observed.items():
                self.expect(interval < len(signatures) and signature == signatures[interval],
                            f"{label}, session {index}, interval {interval}: signature "
                            f"{signature:#x}, model {signatures[interval] if interval < len(signatures) else None}")
        self.progress(f"{label}: {sum(len(s) for s in seen.values())} interval signatures "
                      f"read during the run, {report.slices_checked} load slices checked")

    async def follow_intervals(self, run, count):
        """Interval signatures by session and interval, read as INTERVALS counts up."""
        width = self.params["MISR_WIDTH"]
        seen = {index: {} for index in range(count)}
        deadline = current_cycle() + 8 * 1024 * 1024
        while current_cycle() < deadline:
            status = await self.regs.read(regs.STATUS)
            for index in range(count):
                base = regs.result_address(index)
                before = await self.regs.read(base + 0x1C)
                if not before or before - 1 in seen[index]:
                    continue
                signature = await self.regs.read(base + 0x14)
                if width > 32:
                    signature |= await self.regs.read(base + 0x18) << 32
                after = await self.regs.read(base + 0x1C)
                if after == before:
                    seen[index][before - 1] = signature
            if not status & regs.STATUS_BUSY:
                return seen
            await wait_cycles(self.POLL_CYCLES)
        raise AssertionError("the long run is still busy after 8 M cycles")


# Random initial state


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class InitialStateTest(BdfTest):
    """Golden words read before any write, which show the simulator's initial values."""

    WORDS = 8

    async def scenario(self):
        self.env.scoreboard.mode = "quiet"
        words = [await self.regs.read(regs.GOLDEN_BASE + 8 * entry) for entry in range(self.WORDS)]
        self.env.scoreboard.mode = "idle"
        folder = build_root() / "top" / "initial_state"
        folder.mkdir(parents=True, exist_ok=True)
        path = folder / f"{cocotb.plusargs['bdf_group']}.json"
        replace_file(path, json.dumps(words))
        self.progress(f"unwritten golden words {[hex(word) for word in words]}, written to {path}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class TopUpPatternTest(ReferenceCutTest):
    """Generated top-up patterns from tester channel data, signed interval by interval."""

    def build_phase(self):
        super().build_phase()
        path = cocotb.plusargs.get("bdf_topup_patterns")
        if not path:
            raise ValueError("TopUpPatternTest needs +bdf_topup_patterns=<file>")
        with open(path) as handle:
            self.pattern_file = json.load(handle)

    async def scenario(self):
        patterns = self.pattern_file["patterns"]
        self.expect(bool(patterns), "the pattern file holds no top-up patterns")
        if not patterns:
            return

        # One top-up session, one interval per pattern, X cells masked per pattern
        filler = [0] * len(patterns[0]["words"])
        session = self.session(mode=regs.MODE_TOPUP, patterns=len(patterns), checkpoint=1,
                               dynamic_masking=1, init=0, pulse_count=[1] * 8,
                               pulse_start=[0] * 8,
                               channel_words=[entry["words"] for entry in patterns] + [filler])
        case = TopUpCase(session, x_cells=self.x_cells())
        for entry in patterns:
            case.cubes.append([tuple(bit) for bit in entry["care"]])
            case.solutions.append(solver.TopUpSolution(entry["words"], entry["mask_seed"], 0, 0))
        run = Globals(sessions=1, seeds=self.random_seeds(), static_mask=0,
                      irq_en=regs.STICKY_DONE | regs.STICKY_FAIL)
        result, _ = await self.run_topup(run, [case], f"{len(patterns)} generated top-up "
                                         "patterns")
        signatures = result.sessions[0].signatures
        self.expect(len(signatures) == len(patterns),
                    f"{len(signatures)} interval signatures for {len(patterns)} patterns")
        self.progress(f"{len(signatures)} interval signatures compared with the model, "
                      f"first {signatures[0]:#010x}")
