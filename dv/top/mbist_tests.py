# Memory BIST top-level tests

import random

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly

from dv.model import config_check, regs
from dv.model.mbist import (PASS_END, PASS_START, READ, SHIFT, WRITE, Collar, CollarConfig,
                            MbistModel, RepairWord, ops_per_address)
from dv.model.mbist_sram import Fault, SramModel
from dv.model.lbist_model import LbistModel
from dv.model.regs import Globals, Session
from dv.top.jtag_agent import MEMORY_SIB
from dv.top.jtag_tests import JtagTest
from dv.top.mbist_agent import BusMonitor, MemoryPorts
from dv.top.tb_env import (
    CLOCK_PERIOD_PS,
    HALF_PERIOD_PS,
    RegisterMirror,
    SignalLog,
    current_cycle,
    edge_time,
    read_value,
    wait_cycles,
    wait_until,
)
from dv.top.top_tests import SIM_TIMEOUT_MS, BdfTest

MEMORY_TIMEOUT_MS = 400
ERROR_LIMIT = 8

# Memory modes, algorithms and background sets
TEST, REPAIR, LOAD = regs.MEM_MODE_TEST, regs.MEM_MODE_REPAIR, regs.MEM_MODE_LOAD
MATS_PLUS, MARCH_C_MINUS, MARCH_SS = 0, 1, 2
SOLID = 0x1
ALL_BACKGROUNDS = 0xF


def stuck(row, column, value):
    return Fault("stuck_at", cell=(row, column), value=value)


def memory_pulse_edges(mbist, session, e0, num_domains):
    """Edges at which each domain pulses in a memory session: the run domains from E0 + 2,
    the chain domains from the chain phase, and the others never."""
    timing = mbist.timing(session)
    end = e0 + timing.end_edge
    run_domains = mbist.run_domains(session.mbist_mode, session.mem_set)
    chain_domains = mbist.chain_domains()
    edges = {}
    for domain in range(num_domains):
        if domain in run_domains:
            first = e0 + 2
        elif domain in chain_domains:
            first = e0 + timing.chain_start + 1
        else:
            first = None
        edges[domain] = list(range(first, end + 1)) if first is not None else []
    return edges


def column_of(memory, bit, mux=0):
    """Physical column of a data bit at a mux position."""
    return bit * memory.col_mux + mux


class MbistTest(BdfTest):
    """Adds the memory model, the bus monitor and the testbench memories to a top test."""

    def build_phase(self):
        super().build_phase()
        self.memories = self.build.memories
        self.bus = BusMonitor("mbist_bus", self)
        self.ports = MemoryPorts(self.memories)
        collars = [Collar(CollarConfig(m.addr_width, m.data_width, m.col_mux, m.read_latency,
                                       m.spare_rows, m.spare_cols)) for m in self.memories]
        self.mbist = MbistModel(self.params, collars)
        self.model = LbistModel({**self.params, **self.cut_model.model_params()},
                                mbist=self.mbist)
        self.mem_sel = None
        self.session_edges = []

    async def scenario(self):
        self.mem_sel = SignalLog(cocotb.top.mbist_mem_sel)
        cocotb.start_soon(self.mem_sel.watch())
        for index in range(len(self.memories)):
            self.ports.clear_faults(index)
            await self.ports.fill(index, 0)
        await self.memory_scenario()
        for index in range(len(self.memories)):
            errors = self.ports.errors(index)
            self.expect(errors == 0, f"memory {index} flagged {errors} accesses with unknown or "
                        "out-of-range inputs")
        self.progress(f"bus monitor followed {self.bus.cycles} cycles")

    def check_phase(self):
        for message in self.bus.errors[:ERROR_LIMIT]:
            self.fail(f"bus: {message}")
        super().check_phase()

    async def memory_scenario(self):
        raise NotImplementedError

    # Memories and faults

    @property
    def num_mems(self):
        return len(self.memories)

    def all_memories(self):
        return (1 << self.num_mems) - 1

    async def plant(self, index, faults):
        """Give memory index a new fault list, both arrays cleared to zero."""
        collar = self.mbist.collars[index]
        c = collar.config
        collar.sram = SramModel(c.addr_width, c.data_width, c.col_mux, c.spare_rows,
                                c.spare_cols, faults=faults)
        collar.drive_repair()
        self.ports.set_faults(index, faults)
        await self.ports.fill(index, 0)

    def mem_session(self, mode, mem_set, algorithm=MATS_PLUS, backgrounds=SOLID):
        return Session(mode=regs.MODE_MEMORY, mbist_mode=mode, algorithm=algorithm,
                       backgrounds=backgrounds, mem_set=mem_set)

    async def write_repair_words(self, index, words):
        """Write words 5 to 7 of a window over APB and into the model's window."""
        for word, value in enumerate(words):
            await self.regs.write(regs.mem_window_address(index, regs.APPLIED_ROWS_LO + 4 * word),
                                  value)
        self.mbist.write_repair(index, self.mirror.windows[index][5:8])

    def cold_reset_model(self):
        self.mbist.cold_reset()
        self.mirror.reset()

    # Runs

    def memory_cycles(self, session):
        timing = self.mbist.timing(session)
        return timing.end_edge + 64

    def run_cycles(self, run, sessions):
        total = 0
        logic = []
        for session in sessions[:run.sessions]:
            if session.mode == regs.MODE_MEMORY:
                total += self.memory_cycles(session) + 64
            else:
                logic.append(session)
        if logic:
            total += super().run_cycles(Globals(**{**run.__dict__, "sessions": len(logic)}), logic)
        return total + 400

    async def memory_run(self, run, sessions, label, **flags):
        """Program, start and check a run that goes to its end."""
        counts = [self.ports.counts(index) for index in range(self.num_mems)]
        result = self.model.run(run, sessions, self.cut_model)
        await self.program(run, sessions)
        start_edge = await self.start()
        self.progress(f"{label}: started at edge {start_edge}")
        await self.wait_idle(self.run_cycles(run, sessions))
        await self.finish_memory(run, sessions, result, start_edge, label, counts, **flags)
        return result

    async def finish_memory(self, run, sessions, result, start_edge, label, counts,
                            stops=None, entered=True):
        """Check the bus, pulses, accesses, results, windows and irq of a finished run."""
        self.mirror.apply_run(result, config_error=not entered)
        self.env.scoreboard.mode = "idle"
        if entered:
            self.check_sessions(run, sessions, result, start_edge, label, counts, stops or {})
        errors = len(self.env.scoreboard.errors)
        await self.read_results()
        self.expect(len(self.env.scoreboard.errors) == errors,
                    f"{label}: {len(self.env.scoreboard.errors) - errors} register reads differ "
                    "from the model")
        await wait_cycles(2)
        irq_en = self.mirror.value(regs.IRQ_EN)[0]
        expected_irq = int(bool(self.mirror.sticky & irq_en))
        self.expect(self.env.cut["irq"].value == expected_irq,
                    f"{label}: irq is {self.env.cut['irq'].value}, expected {expected_irq}")
        records = [hex(result.records[i].words()[0]) for i in range(run.sessions)] \
            if entered else []
        self.progress(f"{label}: sticky {self.mirror.sticky:#x}, RES_STATUS {records}, windows "
                      f"{[hex(window[0]) for window in self.mirror.windows]}")

    # Bus, chain, pulses and accesses of the memory sessions

    def check_sessions(self, run, sessions, result, start_edge, label, counts, stops):
        observed = self.bus.since(start_edge)
        chain = self.bus.chain_since(start_edge)
        cursor = 0
        expected_counts = [[0, 0] for _ in range(self.num_mems)]
        chain_bits = 0
        self.session_edges = []
        for index in range(min(run.sessions, len(result.sessions))):
            session = sessions[index]
            if session.mode != regs.MODE_MEMORY:
                continue
            outcome = result.sessions[index].trace
            tag = f"{label}, session {index}"
            cycles = self.mbist.bus_cycles(session)
            stop = stops.get(index)
            if stop is not None:
                cycles = {name: values[:stop] for name, values in cycles.items()}
            positions = np.flatnonzero(cycles["op"] != 0)
            mine = observed[cursor:cursor + len(positions)]
            cursor += len(positions)
            if len(mine) < len(positions):
                self.fail(f"{tag}: {len(mine)} bus operations, the model gives {len(positions)}")
                return
            self.compare_ops(tag, mine, cycles, positions)

            # Find E0 from the first operation and check the scan enables there
            e0 = mine[0].edge - int(positions[0]) - self.params["MBIST_PIPE"] - 2
            cut_se = self.env.cut["cut_se"]
            self.expect(cut_se.before_edge(e0) != 0 and cut_se.after_edge(e0) == 0,
                        f"{tag}: cut_se is {cut_se.before_edge(e0):#x} before and "
                        f"{cut_se.after_edge(e0):#x} after edge {e0}, which the first operation "
                        "puts at E0")
            self.session_edges.append(e0)
            if stop is None:
                self.check_pulses(tag, session, e0)

            # Compare the chain bits with the model's words
            shifts = int(np.count_nonzero(cycles["op"] == SHIFT))
            sent = [bit for bit, _ in chain[chain_bits:chain_bits + shifts]]
            received = [bit for _, bit in chain[chain_bits:chain_bits + shifts]]
            chain_bits += shifts
            self.compare_chain(tag, "mbist_chain_so", received, outcome.received)
            self.compare_chain(tag, "mbist_chain_si", sent, outcome.sent)

            # Count the reads and writes that reach each selected memory
            for memory in range(self.num_mems):
                if not (session.mem_set >> memory) & 1:
                    continue
                inside = cycles["addr"] < self.memories[memory].depth
                for slot, op in enumerate((READ, WRITE)):
                    expected_counts[memory][slot] += int(np.count_nonzero((cycles["op"] == op)
                                                                          & inside))
        extra = observed[cursor:]
        self.expect(not extra, f"{label}: {len(extra)} bus operations past the model's, first "
                    f"{extra[0] if extra else ''}")
        for memory in range(self.num_mems):
            now = self.ports.counts(memory)
            delta = [now[0] - counts[memory][0], now[1] - counts[memory][1]]
            self.expect(delta == expected_counts[memory],
                        f"{label}: memory {memory} took {delta[0]} reads and {delta[1]} writes, "
                        f"the model gives {expected_counts[memory]}")

    def compare_ops(self, tag, mine, cycles, positions):
        first = mine[0].edge - int(positions[0])
        offsets = np.array([op.edge - first for op in mine])
        moved = np.flatnonzero(offsets != positions)
        if moved.size:
            where = int(moved[0])
            self.fail(f"{tag}: operation {where} ({mine[where]}) is at bus cycle "
                      f"{offsets[where]}, the model puts it at {positions[where]}")
            return
        fields = {name: np.array([getattr(op, attribute) for op in mine]) for name, attribute in
                  (("op", "op"), ("addr", "addr"), ("data", "data"), ("background", "background"),
                   ("element", "element"), ("pass", "pass_"), ("repair", "repair"))}
        expected = {name: values[positions] for name, values in cycles.items()}
        access = np.isin(expected["op"], (READ, WRITE))
        marker = np.isin(expected["op"], (PASS_START, PASS_END))
        wrong = fields["op"] != expected["op"]
        for name in ("addr", "data", "background", "element"):
            wrong |= access & (fields[name] != expected[name])
        for name in ("pass", "repair"):
            wrong |= (access | marker) & (fields[name] != expected[name])
        if wrong.any():
            where = int(np.flatnonzero(wrong)[0])
            model = {name: int(values[where]) for name, values in expected.items()}
            self.fail(f"{tag}: {int(wrong.sum())} operations differ from the model, first "
                      f"{mine[where]}, model {model}")

    def compare_chain(self, tag, name, bits, words):
        expected = []
        for word in words:
            expected += [(word >> bit) & 1 for bit in range(32)]
        observed = bits[:len(expected)]
        if observed != expected:
            where = next((i for i, (a, b) in enumerate(zip(observed, expected)) if a != b),
                         min(len(observed), len(expected)))
            self.fail(f"{tag}: {name} differs from the model from bit {where} of "
                      f"{len(expected)} (window {self.num_mems - 1 - where // 256}, word "
                      f"{where // 32 % 8})")

    def check_pulses(self, tag, session, e0):
        """Run domains pulse from E0 + 2, chain domains from the chain phase, others never."""
        end = e0 + self.mbist.timing(session).end_edge
        pulses = memory_pulse_edges(self.mbist, session, e0, self.params["NUM_DOMAINS"])
        for domain, expected in pulses.items():
            observed = self.env.cut.pulses(domain, e0 + 1, end + 1)
            if observed != expected:
                seen = f"{observed[0]} to {observed[-1]}" if observed else "nowhere"
                wanted = f"{expected[0]} to {expected[-1]}" if expected else "nowhere"
                self.fail(f"{tag}: cut_clk[{domain}] pulsed {len(observed)} times from edge "
                          f"{seen}, expected {len(expected)} from {wanted}")
        sel_before = self.mem_sel.after_edge(end)
        sel_after = self.mem_sel.after_edge(end + 1)
        self.expect(sel_before == session.mem_set and sel_after == 0,
                    f"{tag}: mbist_mem_sel {sel_before:#x} after edge {end} and {sel_after:#x} "
                    f"after edge {end + 1}, expected {session.mem_set:#x} and 0")
        cut_se = self.env.cut["cut_se"]
        self.expect(cut_se.after_edge(end + 1) == 0 and cut_se.after_edge(end + 2) != 0,
                    f"{tag}: cut_se {cut_se.after_edge(end + 1):#x} after edge {end + 1} and "
                    f"{cut_se.after_edge(end + 2):#x} after edge {end + 2}, expected it to rise "
                    f"at {end + 2}")

    # Collar repair outputs

    def repair_outputs(self, index):
        """Rows and columns that the collar's repair outputs replace, and stray enables."""
        node = cocotb.top.g_mem[index]
        memory = self.memories[index]
        row_en = read_value(node.mem_row_repair_en)
        row_addr = read_value(node.mem_row_repair_addr)
        col_en = read_value(node.mem_col_repair_en)
        col_bit = read_value(node.mem_col_repair_bit)
        row_mask = (1 << memory.row_width) - 1
        rows = [(row_addr >> (memory.row_width * i)) & row_mask if (row_en >> i) & 1 else None
                for i in range(memory.spare_rows)]
        cols = [(col_bit >> (7 * j)) & 0x7F if (col_en >> j) & 1 else None
                for j in range(memory.spare_cols)]
        stray = (row_en >> memory.spare_rows, col_en >> memory.spare_cols)
        return rows, cols, stray

    def check_repair_outputs(self, label):
        """Compare every collar's repair outputs with the model's applied register."""
        for index in range(self.num_mems):
            rows, cols, stray = self.repair_outputs(index)
            applied = self.mbist.applied(index)
            self.expect(rows == list(applied.rows) and cols == list(applied.cols)
                        and stray == (0, 0),
                        f"{label}: collar {index} replaces rows {rows} and columns {cols} "
                        f"(stray enables {stray}), the model applies rows {applied.rows} and "
                        f"columns {applied.cols}")

    # Mission mode

    async def mission_check(self, index, addresses, label, expect_clean=False):
        """Write and read addresses through the functional port and compare with the model's
        SRAM under its applied repair."""
        memory = self.memories[index]
        sram = self.mbist.collars[index].sram
        rng = random.Random(index * 7919 + len(addresses))
        mismatches = 0
        written = {}
        for address in addresses:
            data = rng.getrandbits(memory.data_width)
            written[address] = data
            await self.ports.write(index, address, data)
            sram.write(address, data)
        for address in addresses:
            observed = await self.ports.read(index, address)
            expected = sram.read(address)
            if observed != expected:
                mismatches += 1
                if mismatches <= 3:
                    self.fail(f"{label}: memory {index} address {address:#x} reads {observed:#x} "
                              f"in mission mode, the model gives {expected:#x}")
            if expect_clean and expected != written[address]:
                self.fail(f"{label}: the model's memory {index} reads {expected:#x} at "
                          f"{address:#x} after {written[address]:#x}, so the repair is not whole")
        self.progress(f"{label}: memory {index}, {len(addresses)} words in mission mode, "
                      f"{mismatches} differ")

    def mission_addresses(self, index, count=12):
        memory = self.memories[index]
        sram = self.mbist.collars[index].sram
        involved = sorted(sram.involved_addresses() | self.faulty_addresses(index))
        rng = random.Random(index)
        picks = [rng.randrange(memory.depth) for _ in range(count)]
        return sorted(set(involved[:24] + picks + [0, memory.depth - 1]))

    def faulty_addresses(self, index):
        """Addresses whose words hold a planted fault, without the repair."""
        sram = self.mbist.collars[index].sram
        memory = self.memories[index]
        addresses = set()
        for row, mux in sram.fault_words():
            if row < sram.rows:
                addresses.add(row << sram.mux_bits | mux)
        for fault in sram.decoder.values():
            addresses.add(fault.address)
        return {address for address in addresses if address < memory.depth}

    def window(self, index):
        return self.mirror.windows[index]

    def status(self, index):
        return self.window(index)[0] & 7


# (a) Key-on run


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class KeyOnRunTest(MbistTest):
    """Memory session with repair on every memory, logic sessions, exit, mission readback."""

    async def memory_scenario(self):
        m = self.memories
        await self.plant(0, [stuck(5, column_of(m[0], 9, 1), 1)])
        await self.plant(1, [Fault("stuck_column", column=column_of(m[1], 3, 1), value=0)])
        await self.plant(2, [Fault("transition_up", cell=(17, 5))])
        await self.plant(3, [Fault("stuck_row", row=2, value=0)])
        sessions = [self.mem_session(REPAIR, self.all_memories()),
                    self.session(patterns=3), self.session(patterns=2, golden_base=1)]
        run = Globals(sessions=3, seeds=self.random_seeds(), irq_en=regs.STICKY_MASK)
        self.with_goldens(run, sessions)
        result = await self.memory_run(run, sessions, "key-on run")
        self.expect(result.records[0].repaired, "the model repairs nothing in the key-on run")
        self.expect(result.sticky & regs.STICKY_MEM_REPAIRED,
                    "the model sets no STICKY bit 6 in the key-on run")
        for index in range(self.num_mems):
            await self.mission_check(index, self.mission_addresses(index), "key-on mission",
                                     expect_clean=self.status(index) == 2)


# (b) Repair outcomes


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class RepairCasesTest(MbistTest):
    """Rows only, columns only, mixed, spares exhausted and failed after repair on memory 2."""

    async def repair_case(self, label, faults, expected_status, index=2):
        await self.plant(index, faults)
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        sessions = [self.mem_session(REPAIR, 1 << index)]
        await self.memory_run(run, sessions, label)
        status = self.status(index)
        self.expect(status == expected_status,
                    f"{label}: the model's status is {status}, the case needs {expected_status}")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        self.mirror.sticky = 0

        # Clear the repair for the next case
        await self.rst_pulse()

    async def rst_pulse(self):
        dut = cocotb.top
        await wait_cycles(1)
        dut.rst_n.value = 0
        self.cold_reset_model()
        await wait_cycles(4)
        dut.rst_n.value = 1
        await wait_cycles(3)

    async def memory_scenario(self):
        m = self.memories[2]
        await self.repair_case("rows only", [stuck(3, 1, 1), stuck(40, 2, 1)], 2)
        await self.repair_case("columns only", [
            Fault("stuck_column", column=column_of(m, 6), value=1),
            Fault("stuck_column", column=column_of(m, 0), value=0)], 2)
        await self.repair_case("mixed", [
            Fault("stuck_column", column=column_of(m, 4), value=1),
            Fault("stuck_row", row=77, value=1), stuck(9, 2, 0)], 2)
        await self.repair_case("spares exhausted", [
            Fault("stuck_row", row=10, value=1), Fault("stuck_row", row=20, value=1),
            Fault("stuck_row", row=30, value=1), stuck(50, 1, 1), stuck(60, 3, 1)], 3)

        # A stuck cell in the spare row that the repair takes
        await self.repair_case("fault in a spare row", [
            stuck(5, 1, 1), stuck(m.rows, 4, 1)], 4)

        # A stuck cell in the spare column, found by the verify pass
        await self.repair_case("fault in a spare column", [
            Fault("stuck_column", column=column_of(m, 2), value=1),
            stuck(0, m.data_width, 1)], 4)


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class ReviewMapTest(MbistTest):
    """16 bits, one spare row, two spare columns, bit lines 3 and 9 and row 200 stuck."""

    async def memory_scenario(self):
        m = self.memories[1]
        self.expect(m.data_width == 16 and m.spare_rows == 1 and m.spare_cols == 2
                    and m.rows > 200, "memory 1 does not have the review map's shape")
        faults = [Fault("stuck_row", row=200, value=1)]
        for bit in (3, 9):
            for mux in range(m.col_mux):
                faults.append(Fault("stuck_column", column=column_of(m, bit, mux), value=1))
        await self.plant(1, faults)
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        await self.memory_run(run, [self.mem_session(REPAIR, 1 << 1)], "review map")
        self.expect(self.status(1) == 2, f"the model's status of the review map is "
                    f"{self.status(1)}, the rule must repair it")
        await self.mission_check(1, self.mission_addresses(1), "review map mission",
                                 expect_clean=True)


# (c) Repair load and repair kept


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class RepairLoadTest(MbistTest):
    """Repair load from the windows, then a test with repair and a new fault, two repair
    sessions in one run and a second run without a cold reset."""

    async def memory_scenario(self):
        m = self.memories[2]

        # Load a fused row 0x35 and column 5 into memory 2, leave memory 3 alone
        await self.write_repair_words(2, RepairWord([0x35, None], [5, None]).words())
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        await self.memory_run(run, [self.mem_session(LOAD, 1 << 2)], "repair load")
        self.expect(self.mbist.applied(2).rows[0] == 0x35,
                    "the model did not load row 0x35 into memory 2")

        # Test with repair, a new fault at row 0x80 and the fused faults
        await self.plant(2, [stuck(0x35, 3, 1), Fault("stuck_column", column=column_of(m, 5),
                                                      value=0), stuck(0x80, 6, 1)])
        await self.memory_run(run, [self.mem_session(REPAIR, 1 << 2)], "repair after load")
        self.expect(self.status(2) == 2, f"status {self.status(2)} after the load and repair")

        # Two repair sessions in one run, the second finding a new fault in memory 3
        await self.plant(3, [stuck(1, 5, 1)])
        run = Globals(sessions=2, irq_en=regs.STICKY_MASK)
        await self.memory_run(run, [self.mem_session(REPAIR, 0b1100),
                                    self.mem_session(REPAIR, 0b1100, MARCH_C_MINUS)],
                              "two repair sessions")

        # A second run without a cold reset
        await self.memory_run(Globals(sessions=1, irq_en=regs.STICKY_MASK),
                              [self.mem_session(TEST, 0b1100)], "second run")
        for index in (2, 3):
            await self.mission_check(index, self.mission_addresses(index), "after the runs",
                                     expect_clean=True)


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class RepairKeptTest(MbistTest):
    """The repair holds through the exit's functional reset and clears with rst_n."""

    async def memory_scenario(self):
        faults = [stuck(7, 3, 0), stuck(100, 1, 1)]
        await self.plant(2, faults)
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        await self.memory_run(run, [self.mem_session(REPAIR, 1 << 2)], "repair")
        acks = self.env.reset_controller.acks
        self.expect(len(acks) >= 1, "the run never saw rst_ack")
        await self.mission_check(2, self.mission_addresses(2), "after the exit",
                                 expect_clean=True)

        # Cold reset clears the applied repair and the windows
        dut = cocotb.top
        await wait_cycles(1)
        dut.rst_n.value = 0
        self.cold_reset_model()
        await wait_cycles(4)
        dut.rst_n.value = 1
        await wait_cycles(3)
        await self.read_results()
        self.expect(self.mbist.applied(2).rows == [None] * self.memories[2].spare_rows,
                    "the model keeps a repair through rst_n")
        await self.mission_check(2, self.mission_addresses(2), "after rst_n")


# (d) Stopped domains on the chain


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class StoppedDomainTest(MbistTest):
    """Memory 2 alone, with collars of both domains before and after it on the chain."""

    async def memory_scenario(self):
        # Give every window different repair words
        for index in range(self.num_mems):
            words = [random.Random(index * 3 + word).getrandbits(32) for word in range(3)]
            await self.write_repair_words(index, words)
        await self.plant(2, [stuck(12, 7, 1)])
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        await self.memory_run(run, [self.mem_session(TEST, 1 << 2)], "memory 2 test")
        await self.memory_run(run, [self.mem_session(LOAD, 1 << 2)], "memory 2 repair load")
        await self.memory_run(run, [self.mem_session(REPAIR, 1 << 3)], "memory 3 repair")


# (e) Pass length and (f) fails on every cycle


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class PassLengthTest(MbistTest):
    """P = B * K * D for the smallest memory alone and for a mixed set."""

    async def memory_scenario(self):
        smallest = min(range(self.num_mems), key=lambda i: self.memories[i].addr_width)
        mixed = (1 << smallest) | (1 << ((smallest + 1) % self.num_mems))
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        cases = [("smallest memory", 1 << smallest, MARCH_C_MINUS, ALL_BACKGROUNDS),
                 ("mixed set", mixed, MATS_PLUS, 0b0101)]
        for label, mem_set, algorithm, backgrounds in cases:
            session = self.mem_session(TEST, mem_set, algorithm, backgrounds)
            start = current_cycle()
            await self.memory_run(run, [session], label)
            ops = [op for op in self.bus.since(start) if op.op in (READ, WRITE)]
            length = ops[-1].edge - ops[0].edge + 1 if ops else 0
            depth = self.mbist.depth(mem_set)
            backgrounds_count = bin(backgrounds).count("1")
            expected = backgrounds_count * ops_per_address(algorithm) * depth
            self.expect(length == expected and len(ops) == expected,
                        f"{label}: the pass runs {length} cycles with {len(ops)} reads and "
                        f"writes, B * K * D is {expected}")
            self.progress(f"{label}: MBIST_PIPE {self.params['MBIST_PIPE']}, pass of {length} "
                          f"cycles, B {backgrounds_count} K {ops_per_address(algorithm)} "
                          f"D {depth}")


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class FailEveryCycleTest(MbistTest):
    """Bits 0 and 2 of memory 2 stuck at opposite values fail every read of both passes."""

    async def memory_scenario(self):
        m = self.memories[2]
        faults = [Fault("stuck_column", column=column_of(m, 0), value=0),
                  Fault("stuck_column", column=column_of(m, 2), value=1)]
        await self.plant(2, faults)
        session = self.mem_session(REPAIR, 1 << 2, MARCH_SS, ALL_BACKGROUNDS)
        cycles = self.mbist.bus_cycles(session)
        reads = int(np.count_nonzero(cycles["op"] == READ)) // 2
        await self.memory_run(Globals(sessions=1, irq_en=regs.STICKY_MASK), [session],
                              "fails on every read")
        fail_count = self.window(2)[0] >> 16
        self.expect(fail_count == min(reads, 0xFFFF),
                    f"the model counts {fail_count} fails in {reads} reads of the test pass")
        self.progress(f"fail count {fail_count} of {reads} reads, status {self.status(2)}")


# (g) Abort, timeout and resets


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class MemoryAbortTest(MbistTest):
    """Abort key and timeout in mid-pass and mid-chain-shift."""

    async def abort_case(self, label, offset, timeout=False):
        await self.plant(2, [stuck(4, 1, 1)])
        session = self.mem_session(REPAIR, 0b1100)
        timing = self.mbist.timing(session)
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        counts = [self.ports.counts(index) for index in range(self.num_mems)]
        if timeout:
            run.timeout = offset
        await self.program(run, [session])
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        if not timeout:
            first = None
            while first is None:
                await wait_cycles(4)
                later = self.bus.since(on_edge)
                first = later[0].edge if later else None
            await self.regs.write(regs.CTRL, regs.ABORT_KEY, at_edge=first + offset)
        await self.wait_idle(timing.end_edge + 400)

        # Take the first cycle without an operation from the bus and check its bounds
        cycles = self.mbist.bus_cycles(session)
        positions = np.flatnonzero(cycles["op"] != 0)
        observed = self.bus.since(start_edge)
        done = len(observed)
        self.expect(0 < done < len(positions), f"{label}: {done} operations of {len(positions)}")
        stop = int(positions[done - 1]) + 1 if done else 0
        origin = observed[0].edge - int(positions[0]) if done else 0
        if not timeout:
            self.expect(abs(origin + stop - (first + offset)) <= self.params["MBIST_PIPE"] + 3,
                        f"{label}: the bus stops at cycle {stop} after edge {origin}, the key "
                        f"was at edge {first + offset}")
        source = "timeout" if timeout else "key"
        result = self.model.run(run, [session], self.cut_model, abort=(0, stop, source))
        end = self.mem_sel.bit_edges(2, False, edge_time(origin + stop))
        self.expect(end and end[0] // CLOCK_PERIOD_PS - (origin + stop)
                    <= self.params["MBIST_PIPE"] + 17,
                    f"{label}: mbist_mem_sel fell at {end[:1]}, the bus stopped after edge "
                    f"{origin + stop}")
        await self.finish_memory(run, [session], result, start_edge, label, counts,
                                 stops={0: stop})
        self.expect(self.mirror.records[0].aborted, f"{label}: the model gives no bit 2")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        self.mirror.sticky = 0

    async def memory_scenario(self):
        session = self.mem_session(REPAIR, 0b1100)
        timing = self.mbist.timing(session)
        pass_length = timing.pass_length
        chain = timing.chain_start + 5 + 300 - timing.first_op
        await self.abort_case("abort in the test pass", pass_length // 2)
        await self.abort_case("abort in the verify pass", pass_length + 40 + pass_length // 3)
        await self.abort_case("abort in the chain shift", chain)
        await self.abort_case("timeout in the test pass", 1, timeout=True)
        await self.abort_case("timeout in the chain shift", 3, timeout=True)


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class MemoryResetTest(MbistTest):
    """rst_n in mid-pass and mid-shift, with an APB access in the first cycle after it."""

    async def reset_case(self, label, offset):
        dut = cocotb.top
        await self.plant(2, [stuck(4, 1, 1)])
        session = self.mem_session(REPAIR, 1 << 2)
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        await self.program(run, [session])
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        later = []
        while not later:
            await wait_cycles(4)
            later = self.bus.since(on_edge)
        await wait_until(edge_time(later[0].edge + offset) + HALF_PERIOD_PS)
        dut.rst_n.value = 0
        await ReadOnly()
        for name in ("mbist_cmd_op", "mbist_mem_sel", "mbist_chain_si", "cut_test_mode"):
            value = read_value(getattr(dut, name))
            self.expect(value == 0, f"{label}: {name} is {value:#x} while rst_n is low")
        self.cold_reset_model()
        self.env.scoreboard.mode = "idle"
        await wait_cycles(4)
        dut.rst_n.value = 1
        release = current_cycle()
        await self.regs.read(regs.STICKY, at_edge=release + 2)
        await self.read_results()
        for index in range(self.num_mems):
            repair = self.window(index)[5:8]
            self.expect(repair == [0, 0, 0], f"{label}: window {index} repair {repair}")
        await self.mission_check(2, self.mission_addresses(2), f"{label}, mission")

    async def memory_scenario(self):
        timing = self.mbist.timing(self.mem_session(REPAIR, 1 << 2))
        await self.reset_case("rst_n in the test pass", timing.pass_length // 2)
        await self.reset_case("rst_n in the chain shift",
                              timing.chain_start + 200 - timing.first_op)


# (h) Lock and TAP


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class MemoryLockTest(MbistTest):
    """Writes to the windows and the session list are refused during a memory session."""

    async def memory_scenario(self):
        session = self.mem_session(TEST, 1 << 3, MARCH_SS, ALL_BACKGROUNDS)
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        counts = [self.ports.counts(index) for index in range(self.num_mems)]
        result = self.model.run(run, [session], self.cut_model)
        await self.program(run, [session])
        start_edge = await self.start()
        await self.wait_test_mode(start_edge)
        refused = 0
        for addr in (regs.mem_window_address(3, regs.APPLIED_ROWS_LO),
                     regs.mem_window_address(0, regs.APPLIED_COLS),
                     regs.SESSION_BASE + regs.MBIST, regs.SESSION_BASE + regs.MEM_SET,
                     regs.RUN_CFG, regs.IRQ_EN):
            transfer = await self.regs.write(addr, 0x12345678)
            refused += transfer.pslverr
            self.expect(transfer.pslverr, f"write to {addr:#06x} accepted during a memory session")
        await self.wait_idle(self.run_cycles(run, [session]))
        await self.finish_memory(run, [session], result, start_edge, "locked run", counts)
        self.progress(f"{refused} writes refused during the memory session")


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class MemoryTapTest(JtagTest, MbistTest):
    """A memory session started over the TAP with its windows read over SIB 7, and TAP
    resets of such a session in mid-pass and mid-shift."""

    async def scenario(self):
        await MbistTest.scenario(self)

    async def memory_scenario(self):
        await JtagTest.scenario(self)

    async def tap_run(self, session):
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        for addr, data in regs.global_writes(run, self.params) + regs.session_writes(
                session, 0, self.params):
            await self.bridge_write(addr, data)
        counts = [self.ports.counts(index) for index in range(self.num_mems)]
        start_edge = await self.bridge_start()
        return run, counts, start_edge

    async def finish_tap(self, run, session, result, start_edge, label, counts, **flags):
        self.mirror.IDLE_STATUS_MASK = RegisterMirror.IDLE_STATUS_MASK & ~regs.STATUS_FROM_TAP
        try:
            await self.finish_memory(run, [session], result, start_edge, label, counts, **flags)
        finally:
            del self.mirror.IDLE_STATUS_MASK

    async def jtag_scenario(self):
        await self.plant(3, [stuck(2, 9, 1)])
        session = self.mem_session(REPAIR, 1 << 3)
        result = self.model.run(Globals(sessions=1, irq_en=regs.STICKY_MASK), [session],
                                self.cut_model)
        run, counts, start_edge = await self.tap_run(session)
        await self.wait_idle(self.memory_cycles(session) + 400)
        await self.finish_tap(run, session, result, start_edge, "TAP run", counts)
        for word in range(regs.MEM_WINDOW_WORDS):
            await self.bridge_read(regs.mem_window_address(3, 4 * word), sib=MEMORY_SIB)
        self.progress(f"window 3 read over SIB {MEMORY_SIB}")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        self.mirror.sticky = 0

        # Reset the TAP in mid-pass and in mid-shift of a longer session
        session = self.mem_session(REPAIR, 1 << 2, MARCH_C_MINUS)
        timing = self.mbist.timing(session)
        await self.tap_reset("trst_n in the test pass", session, timing.pass_length // 2, True)
        await self.tap_reset("TAP reset in the chain shift", session,
                             timing.chain_start + 500 - timing.first_op, False)

    async def tap_reset(self, label, session, offset, use_trst):
        run, counts, start_edge = await self.tap_run(session)
        on_edge = await self.wait_test_mode(start_edge)
        later = []
        while not later:
            await wait_cycles(4)
            later = self.bus.since(on_edge)
        target = later[0].edge + offset
        if use_trst:
            await wait_until(edge_time(target) + HALF_PERIOD_PS)
            await self.driver.assert_trst()
            await self.driver.idle(4)
            await self.driver.release_trst()
        else:
            await self.driver.idle_until(edge_time(target - 12))
            await self.driver.reset_tms()
        await self.wait_idle(self.memory_cycles(session) + 400)

        # Take the stop from the bus, as for an abort, and follow the model from there
        cycles = self.mbist.bus_cycles(session)
        positions = np.flatnonzero(cycles["op"] != 0)
        done = len(self.bus.since(start_edge))
        self.expect(0 < done < len(positions), f"{label}: {done} operations of {len(positions)}")
        stop = int(positions[done - 1]) + 1 if done else 0
        result = self.model.run(run, [session], self.cut_model, abort=(0, stop, "tap"))
        await self.finish_tap(run, session, result, start_edge, label, counts, stops={0: stop})
        await self.regs.read(regs.ERROR_INFO)
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        self.mirror.sticky = 0


# (i) Fault classes


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class FaultClassTest(MbistTest):
    """Every fault class on memory 3 under each algorithm, detected or missed as the
    specification's table says."""

    # (fault, {algorithm: detected}), a missing algorithm means not claimed
    def cases(self):
        m = self.memories[3]
        col = m.col_mux
        return [
            ("stuck-at", [stuck(3, 2 * col + 1, 0)], {0: True, 1: True, 2: True}),
            ("stuck row", [Fault("stuck_row", row=5, value=1)], {0: True, 1: True, 2: True}),
            ("stuck column", [Fault("stuck_column", column=4 * col, value=1)],
             {0: True, 1: True, 2: True}),
            ("decoder, no cell", [Fault("decoder_none", address=9, value=0)],
             {0: True, 1: True, 2: True}),
            ("decoder, another cell", [Fault("decoder_other", address=9, target=30)],
             {0: True, 1: True, 2: True}),
            ("decoder, two cells", [Fault("decoder_multi", address=9, target=40, value=0)],
             {0: True, 1: True, 2: True}),
            ("rising transition", [Fault("transition_up", cell=(4, 3))],
             {0: True, 1: True, 2: True}),
            ("falling transition", [Fault("transition_down", cell=(4, 3))],
             {0: False, 1: True, 2: True}),
            ("inversion coupling", [Fault("inversion_coupling", aggressor=(1, 2), cell=(6, 5),
                                          trigger=1)], {1: True, 2: True}),
            ("idempotent coupling", [Fault("idempotent_coupling", aggressor=(6, 2),
                                           cell=(1, 5), trigger=0, value=1)], {1: True, 2: True}),
            ("state coupling", [Fault("state_coupling", aggressor=(2, 0), cell=(5, 1),
                                      trigger=1, value=0)], {1: True, 2: True}),
            ("deceptive read destructive", [Fault("read_destructive", cell=(3, 6))],
             {0: False, 1: False, 2: True}),
        ]

    async def memory_scenario(self):
        run = Globals(sessions=1)
        for label, faults, claims in self.cases():
            for algorithm in range(3):
                await self.plant(3, faults)
                session = self.mem_session(TEST, 1 << 3, algorithm, SOLID)
                await self.memory_run(run, [session], f"{label}, algorithm {algorithm}")
                detected = self.status(3) == 5
                claim = claims.get(algorithm)
                if claim is not None:
                    self.expect(detected == claim,
                                f"{label}, algorithm {algorithm}: the model "
                                f"{'detects' if detected else 'misses'} it, the table says "
                                f"{'detected' if claim else 'missed'}")
                await self.regs.write(regs.STICKY, regs.STICKY_MASK)
                self.mirror.sticky = 0


# (j) Configuration codes


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class MemoryConfigTest(MbistTest):
    """Codes 5, 16, 17 and 18 of memory sessions."""

    async def memory_scenario(self):
        n = self.num_mems
        cases = [
            ("memory mode 3", self.mem_session(3, 1), 5),
            ("empty memory set", self.mem_session(TEST, 0), 16),
            ("memory past NUM_MEMS", self.mem_session(REPAIR, 1 << n), 16),
            ("algorithm 3", self.mem_session(TEST, 1, 3), 17),
            ("no background", self.mem_session(REPAIR, 1, MATS_PLUS, 0), 18),
            ("repair load ignores the algorithm", self.mem_session(LOAD, 1, 9, 0), 0),
        ]
        for label, session, code in cases:
            run = Globals(sessions=2, seeds=self.random_seeds(), irq_en=regs.STICKY_CONFIG_ERROR)
            sessions = [self.session(patterns=2), session]
            run.goldens = self.model.goldens_for(Globals(sessions=1, seeds=run.seeds),
                                                 sessions[:1], self.cut_model)
            self.expect(config_check.check(run, sessions, self.params)[0] == code,
                        f"{label}: the model's check gives another code than {code}")
            if code == 0:
                await self.memory_run(run, sessions, label)
                continue
            result = self.model.run(run, sessions, self.cut_model)
            await self.program(run, sessions)
            counts = [self.ports.counts(index) for index in range(self.num_mems)]
            start_edge = await self.start()
            await self.wait_idle(400)
            await self.finish_memory(run, sessions, result, start_edge, label, counts,
                                     entered=False)
            await self.regs.write(regs.STICKY, regs.STICKY_MASK)
            self.mirror.sticky = 0
            self.progress(f"{label}: code {result.error_code} in session {result.error_session}")


# Sweep builds


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class MemorySmokeTest(MbistTest):
    """A repair of every memory with one stuck cell each, a repair load and a test, on any build."""

    async def memory_scenario(self):
        await self.regs.read(regs.PARAM4)
        shallow = [i for i, m in enumerate(self.memories) if m.addr_width <= 10]
        deep = [i for i in range(self.num_mems) if i not in shallow]
        for index in shallow:
            m = self.memories[index]
            await self.plant(index, [stuck(m.rows - 1, m.data_width * m.col_mux - 1, 1)])
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)
        mem_set = sum(1 << index for index in shallow)
        if mem_set:
            await self.memory_run(run, [self.mem_session(REPAIR, mem_set)], "repair")

        # Load the repair words of every memory and test the shallow ones again
        for index in range(self.num_mems):
            m = self.memories[index]
            rows = [index % max(1, m.rows)] * min(1, m.spare_rows)
            cols = [m.data_width - 1] * min(1, m.spare_cols)
            await self.write_repair_words(index, RepairWord(rows, cols).words())
        await self.memory_run(run, [self.mem_session(LOAD, self.all_memories())], "repair load")
        if mem_set:
            await self.memory_run(run, [self.mem_session(TEST, mem_set)], "test")
        if deep:
            self.progress(f"memories {deep} take part in the repair load only")
        for index in shallow[:2]:
            await self.mission_check(index, self.mission_addresses(index, 6), "mission")


# Large build


# Leave out memories 0 and 4, the two of 14 address bits, because either would double every
# pass. Memory 12 in domain 4 then sets D = 2^13, the least that reaches all eight domains.
LARGE_DEEP = (0, 4)

# Memory table of the large build, as (address bits, domain, spare rows, spare columns)
LARGE_SHAPE = [(14, 0, 0, 0), (12, 1, 1, 1), (10, 2, 2, 2), (8, 3, 3, 0), (14, 4, 4, 1),
               (12, 5, 0, 2), (10, 6, 1, 0), (8, 7, 2, 1), (11, 0, 3, 2), (9, 1, 4, 0),
               (7, 2, 0, 1), (5, 3, 1, 2), (13, 4, 2, 0), (6, 5, 3, 1), (4, 6, 4, 2),
               (12, 7, 0, 0)]


def clipped_repair(memory, rows, cols):
    """Repair that a collar keeps of a loaded word: its own spares, row and bit widths."""
    row_mask = (1 << memory.row_width) - 1
    bit_mask = (1 << max(1, (memory.data_width - 1).bit_length())) - 1
    rows = list(rows) + [None] * 4
    cols = list(cols) + [None] * 2
    return (
        [None if row is None else row & row_mask for row in rows[:memory.spare_rows]],
        [None if col is None else col & bit_mask for col in cols[:memory.spare_cols]],
    )


@pyuvm.test(timeout_time=MEMORY_TIMEOUT_MS, timeout_unit="ms")
class LargeRepairTest(MbistTest):
    """Large build: a repair load of all 16 memories, then a test with repair and a test
    without repair of memories 1 to 3 and 5 to 15 under MATS+, which take at least one
    memory in each of the 8 domains. Faults sit in memories with spare rows only (3, 9,
    12), spare columns only (5, 10), both (7, 8, 11, 13, 14) and none (15). Memories 0 and
    4 (14 address bits) take part in the repair load only."""

    # Repair words written into the windows before the load, as (rows, columns). Memories 0
    # and 15 have no spares and memory 12 has 12 row bits, so the collars drop part of them.
    LOADS = {
        0: ([0x1234], [5]),
        1: ([None], [31]),
        2: ([None, 0x1F0], [None, 3]),
        3: ([0x80], []),
        4: ([0x123, None, 0xABC, None], [100]),
        6: ([0x3FF], []),
        8: ([0x40], []),
        12: ([None, 0xF005], []),
        15: ([0x2A], [1]),
    }

    def faults(self):
        """Faults of each memory, with the status and the applied repair (rows, columns)
        that the allocation rule gives after the test with repair."""
        m = self.memories
        return {
            # Spare rows only
            3: ([stuck(0x80, 4, 1), stuck(0x10, 6, 1)], 2, ([0x80, 0x10, None], [])),
            9: ([stuck(3, 1, 1), stuck(200, 2, 0), stuck(m[9].rows - 1, 3, 1)], 2,
                ([3, m[9].rows - 1, 200, None], [])),
            12: ([Fault("stuck_row", row=0x800, value=1), stuck(0x005, column_of(m[12], 7), 1)],
                 2, ([0x800, 0x005], [])),

            # Spare columns only
            5: ([stuck(7, column_of(m[5], 2, 3), 1), stuck(300, column_of(m[5], 17, 6), 0)], 2,
                ([], [2, 17])),
            10: ([Fault("stuck_column", column=column_of(m[10], 20, 1), value=1)], 2,
                 ([], [20])),

            # Both, a rising transition taking a row at the end of the pass
            7: ([Fault("transition_up", cell=(17, column_of(m[7], 5, 1)))], 2,
                ([17, None], [None])),

            # Both, beside the loaded row: a column taken on the third row that fails in
            # bit 7, a stuck row, and a cell left pending until the end of the pass
            8: ([stuck(0x40, column_of(m[8], 11, 2), 0),
                 Fault("stuck_column", column=column_of(m[8], 7, 2), value=1),
                 Fault("stuck_row", row=300, value=0), stuck(9, column_of(m[8], 1), 1)], 2,
                ([0x40, 300, 9], [7, None])),

            # Both, three failing bits in one word take the row and a fourth cell a column
            11: ([stuck(1, column_of(m[11], 0, 5), 1), stuck(1, column_of(m[11], 5, 5), 1),
                  stuck(1, column_of(m[11], 9, 5), 1), stuck(3, column_of(m[11], 12, 2), 0)],
                 2, ([1], [12, None])),

            # Both, spares exhausted
            13: ([Fault("stuck_row", row=10, value=1), Fault("stuck_row", row=20, value=1),
                  Fault("stuck_row", row=30, value=1), stuck(50, 1, 1), stuck(60, 3, 1)], 3,
                 ([10, 20, 30], [1])),

            # Both, the spare row that the repair takes has a stuck cell of its own
            14: ([stuck(1, column_of(m[14], 1, 1), 1), stuck(m[14].rows, column_of(m[14], 6), 1)],
                 4, ([1, None, None, None], [None, None])),

            # None, one stuck cell overflows at once
            15: ([stuck(100, column_of(m[15], 50, 3), 1)], 3, ([], [])),
        }

    def check_build(self):
        m = self.memories
        shape = [(x.addr_width, x.domain, x.spare_rows, x.spare_cols) for x in m]
        sizes = {name: self.params[name] for name in ("NUM_MEMS", "NUM_DOMAINS",
                                                       "MBIST_ADDR_WIDTH", "MBIST_PIPE")}
        return self.expect(shape == LARGE_SHAPE and sizes == dict(
            NUM_MEMS=16, NUM_DOMAINS=8, MBIST_ADDR_WIDTH=14, MBIST_PIPE=2),
            f"the build has memories {shape} and {sizes}, not the large build's")

    def check_applied(self, label, expected):
        """Compare the model's applied repair with the repair that the case was built for."""
        for index, (rows, cols) in expected.items():
            applied = self.mbist.applied(index)
            self.expect(applied.rows == rows and applied.cols == cols,
                        f"{label}: the model applies rows {applied.rows} and columns "
                        f"{applied.cols} to memory {index}, the case needs {rows} and {cols}")

    def check_statuses(self, label, expected):
        statuses = [self.status(index) for index in range(self.num_mems)]
        self.expect(statuses == expected, f"{label}: the model's statuses are {statuses}, the "
                    f"cases need {expected}")
        self.progress(f"{label}: statuses {statuses}")

    def check_pass_lengths(self, label, session, start_edge):
        """Each pass runs B * K * D reads and writes without a gap, D from the address
        widths of the set."""
        widths = [m.addr_width for i, m in enumerate(self.memories) if (session.mem_set >> i) & 1]
        depth = 1 << max(widths)
        backgrounds = bin(session.backgrounds).count("1")
        k = ops_per_address(session.algorithm)
        expected = backgrounds * k * depth
        timing = self.mbist.timing(session)
        self.expect(timing.pass_length == expected and timing.depth == depth,
                    f"{label}: the model gives a pass of {timing.pass_length} cycles at depth "
                    f"{timing.depth}, B * K * D is {expected} at depth {depth}")
        ops = [op for op in self.bus.since(start_edge) if op.op in (READ, WRITE)]
        passes = (0, 1) if session.mbist_mode == REPAIR else (0,)
        for pass_kind in passes:
            name = ("test", "verify")[pass_kind]
            mine = [op for op in ops if op.pass_ == pass_kind]
            length = mine[-1].edge - mine[0].edge + 1 if mine else 0
            self.expect(length == expected and len(mine) == expected,
                        f"{label}, {name} pass: {length} cycles with {len(mine)} reads and "
                        f"writes, B * K * D is {expected}")
            self.progress(f"{label}, {name} pass: {length} cycles, MBIST_PIPE "
                          f"{self.params['MBIST_PIPE']}, B {backgrounds} K {k} D {depth}")
        passes_seen = {op.pass_ for op in ops}
        self.expect(passes_seen == set(passes), f"{label}: reads and writes of passes "
                    f"{sorted(passes_seen)} on the bus")

    async def clear_sticky(self):
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)
        self.mirror.sticky = 0

    async def memory_scenario(self):
        if not self.check_build():
            return
        n = self.num_mems
        m = self.memories
        mem_set = sum(1 << i for i in range(n) if i not in LARGE_DEEP)
        domains = {m[i].domain for i in range(n) if (mem_set >> i) & 1}
        self.expect(domains == set(range(8)), f"the set {mem_set:#x} reaches domains "
                    f"{sorted(domains)} only")
        run = Globals(sessions=1, irq_en=regs.STICKY_MASK)

        # Load every memory from its window
        loaded = {}
        for index in range(n):
            rows, cols = self.LOADS.get(index, ([], []))
            await self.write_repair_words(index, RepairWord(rows, cols).words())
            loaded[index] = clipped_repair(m[index], rows, cols)
        await self.memory_run(run, [self.mem_session(LOAD, self.all_memories())], "repair load")
        self.check_applied("repair load", loaded)
        self.check_repair_outputs("after the repair load")
        self.check_statuses("repair load", [0] * n)
        await self.clear_sticky()

        # Test with repair
        cases = self.faults()
        for index, (faults, _, _) in cases.items():
            await self.plant(index, faults)
        session = self.mem_session(REPAIR, mem_set, MATS_PLUS, SOLID)
        start = current_cycle()
        result = await self.memory_run(run, [session], "test with repair")
        self.check_pass_lengths("test with repair", session, start)
        repaired = {**loaded, **{index: case[2] for index, case in cases.items()}}
        self.check_applied("test with repair", repaired)
        self.check_repair_outputs("after the test with repair")
        self.check_statuses("test with repair", [
            cases[i][1] if i in cases else 0 if i in LARGE_DEEP else 1 for i in range(n)])
        record = result.records[0]
        self.expect(record.fail and record.repaired,
                    "the model's record of the test with repair lacks bit 1 or bit 3")
        await self.clear_sticky()

        # Test without repair on the checkerboard, every fault still planted
        session = self.mem_session(TEST, mem_set, MATS_PLUS, 0b0010)
        start = current_cycle()
        result = await self.memory_run(run, [session], "test without repair")
        self.check_pass_lengths("test without repair", session, start)
        self.check_applied("test without repair", repaired)
        self.check_repair_outputs("after the test without repair")
        self.check_statuses("test without repair", [
            0 if i in LARGE_DEEP else 5 if i in cases and cases[i][1] != 2 else 1
            for i in range(n)])
        record = result.records[0]
        self.expect(record.fail and not record.repaired,
                    "the model's record of the test without repair is not failed only")

        # Read the repaired memories back in mission mode
        for index in (9, 5, 8):
            await self.mission_check(index, self.mission_addresses(index, 6), "mission",
                                     expect_clean=True)
