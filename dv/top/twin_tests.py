# Mission twin tests

import random

import cocotb
import pyuvm
from pyuvm import ConfigDB

from dv.model import regs
from dv.model.regs import Globals, Session
from dv.top.builds import BUILDS
from dv.top.checked_test import CheckedTest
from dv.top.tb_env import BdfEnv, current_cycle, edge_time, read_value, wait_cycles

SIM_TIMEOUT_MS = 60
MISSION_CYCLES = 4000
POLL_CYCLES = 64
RUN_LIMIT_CYCLES = 40000
WITHHELD_CYCLES = 300

# RUN_CFG fields of a run of one domain
RUN_SCOPE_ONE_DOMAIN = 1 << 8
RUN_DOMAIN_LSB = 12


class TwinTest(CheckedTest):
    """Brings the block and both CUT instances out of reset and runs a scenario."""

    def build_phase(self):
        super().build_phase()
        self.build = BUILDS[cocotb.plusargs["bdf_build"]]
        self.params = self.build.params()
        ConfigDB().set(None, "*", "PARAMS", self.params)
        self.env = BdfEnv("env", self)
        self.rng = random.Random(0x7717)

    async def run_phase(self):
        self.raise_objection()
        await self.env.bring_up()

        # Leave register predictions out, the tests here check the CUT side only
        self.env.scoreboard.mode = "quiet"
        self.progress(f"{type(self).__name__} on the {self.build.name} build")
        await self.scenario()
        self.progress(f"{type(self).__name__} finished with {len(self.failures)} failures")
        self.drop_objection()

    async def scenario(self):
        raise NotImplementedError

    @property
    def all_domains(self):
        return (1 << self.params["NUM_DOMAINS"]) - 1

    async def expect_equal(self, domains, cycles, label):
        """Compare the domains of a mask with the twin for a number of cycles."""
        twin = self.env.twin
        twin.disable()
        await wait_cycles(1)
        twin.enable(domains)
        await wait_cycles(cycles)
        counts = twin.counts()
        twin.disable()
        differing = {domain: count for domain, count in enumerate(counts)
                     if (domains >> domain) & 1 and count}
        self.expect(not differing, f"{label}: cycles in which a domain differs from the twin "
                    f"{differing}")
        self.progress(f"{label}: domains {domains:#x} equal to the twin for {cycles} cycles")

    async def start_run(self, domains, scope_domain=None):
        """Program and start a two-pattern BIST run, of one domain when scope_domain is set."""
        width = self.params["PRPG_WIDTH"]
        run = Globals(sessions=1,
                      seeds=[self.rng.getrandbits(width) | 1 for _ in range(self.params["NUM_SEEDS"])])
        session = Session(domains=domains, patterns=2, tp_ctrl=0, tp_obs=0)
        writes = regs.global_writes(run, self.params) + regs.session_writes(session, 0, self.params)
        if scope_domain is not None:
            scope = RUN_SCOPE_ONE_DOMAIN | scope_domain << RUN_DOMAIN_LSB
            writes = [(addr, data | scope if addr == regs.RUN_CFG else data)
                      for addr, data in writes]
        await self.regs.write_all(writes)
        transfer = await self.regs.write(regs.CTRL, regs.START_KEY)
        self.expect(not transfer.pslverr, "START was refused")
        return transfer.complete_edge

    async def wait_idle(self, limit_cycles=RUN_LIMIT_CYCLES):
        """Poll STATUS outside whole-chip test mode until busy falls."""
        deadline = current_cycle() + limit_cycles
        while True:
            if not self.env.cut["cut_test_mode"].value:
                status = await self.regs.read(regs.STATUS)
                if not status & regs.STATUS_BUSY:
                    return current_cycle()
            if current_cycle() > deadline:
                raise AssertionError(f"the block is still busy after {limit_cycles} cycles")
            await wait_cycles(POLL_CYCLES)

    @property
    def regs(self):
        return self.env.regs


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class TwinMissionTest(TwinTest):
    """The CUT equals its twin in mission mode, differs in a whole-chip run and is equal
    again after the exit reset."""

    async def scenario(self):
        await self.expect_equal(self.all_domains, MISSION_CYCLES, "after power-on reset")

        # Compare through a whole-chip run, which must show differences
        twin = self.env.twin
        twin.enable(self.all_domains)
        start_edge = await self.start_run(self.all_domains)
        self.progress(f"whole-chip run started at edge {start_edge}")
        idle_edge = await self.wait_idle()
        counts = twin.counts()
        twin.disable()
        self.progress(f"whole-chip run idle at edge {idle_edge}, cycles differing from the "
                      f"twin per domain {counts}")
        self.expect(any(counts), "the CUT never differed from the twin in a whole-chip run, "
                    "so the comparison proves nothing")
        resets = self.env.reset_controller.reset_domains
        self.expect(resets[-1:] == [self.all_domains], f"the reset controller reset domains "
                    f"{resets[-1:]}, expected {self.all_domains:#x}")

        await self.expect_equal(self.all_domains, MISSION_CYCLES, "after the whole-chip run")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class TwinDomainRunTest(TwinTest):
    """In a run of one domain every other domain equals the twin in every cycle, and every
    domain equals it after the exit. The reset controller withholds rst_ack for a while."""

    async def scenario(self):
        twin = self.env.twin
        cut = self.env.cut
        responder = self.env.reset_controller
        domains = self.params["NUM_DOMAINS"]

        # Domain 3 of the reference CUT has no cells
        tested = 3 if self.build.ref_cut else min(domains, self.params["NUM_CHAINS"])
        for domain in range(tested):
            others = self.all_domains & ~(1 << domain)
            await self.expect_equal(self.all_domains, 200, f"before the run of domain {domain}")

            # Run the domain with every other domain compared throughout
            responder.withhold()
            twin.enable(self.all_domains)
            start_edge = await self.start_run(1 << domain, scope_domain=domain)
            await cut.wait_for("rst_req", lambda value: value == 1, RUN_LIMIT_CYCLES)
            request_edge = current_cycle()
            await wait_cycles(WITHHELD_CYCLES)
            acks = [t for t, _, new in cut["rst_ack"].changes(edge_time(start_edge)) if new]
            self.expect(not acks, f"run of domain {domain}: rst_ack rose while withheld")
            responder.answer()
            idle_edge = await self.wait_idle()
            counts = twin.counts()
            twin.disable()
            self.progress(f"run of domain {domain}: START at {start_edge}, rst_req at "
                          f"{request_edge}, idle at {idle_edge}, cycles differing from the twin "
                          f"{counts}")
            self.expect(not any(counts[other] for other in range(domains) if (others >> other) & 1),
                        f"run of domain {domain}: other domains differed from the twin {counts}")
            self.expect(counts[domain] > 0, f"run of domain {domain}: the domain never differed "
                        "from the twin, so the comparison proves nothing")
            resets = responder.reset_domains
            self.expect(resets[-1:] == [1 << domain], f"run of domain {domain}: the reset "
                        f"controller reset domains {resets[-1:]}, expected {1 << domain:#x}")

            # Show that the run isolated and tested the domain
            start_ps = edge_time(start_edge)
            iso_rises = cut["cut_iso"].bit_edges(domain, True, start_ps)
            iso_falls = cut["cut_iso"].bit_edges(domain, False, start_ps)
            test_rises = cut["cut_domain_test"].bit_edges(domain, True, start_ps)
            self.expect(len(iso_rises) == 1 and len(iso_falls) == 1 and len(test_rises) == 1,
                        f"run of domain {domain}: cut_iso rose {iso_rises} and fell {iso_falls}, "
                        f"cut_domain_test rose {test_rises}")
            foreign = [(name, time_ps, old, new) for name in ("cut_iso", "cut_domain_test")
                       for time_ps, old, new in cut[name].changes(start_ps) if (old ^ new) & others]
            self.expect(not foreign, f"run of domain {domain}: other domains' bits changed "
                        f"{foreign[:3]}")
            self.expect(read_value(cocotb.top.rst_domains) == self.all_domains,
                        f"run of domain {domain}: rst_domains not all ones when idle")

            await self.expect_equal(self.all_domains, MISSION_CYCLES,
                                    f"after the run of domain {domain}")
