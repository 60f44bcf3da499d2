# TAP, IJTAG and bridge tests

import cocotb
import pyuvm
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer

from dv.model import regs, timeline
from dv.model.regs import Globals
from dv.top.jtag_agent import (
    BYPASS,
    GOLDEN_SIB,
    IDCODE,
    IDCODE_LENGTH,
    IDCODE_VALUE,
    IDLE,
    IJTAG,
    IR_CAPTURE,
    IR_LENGTH,
    MARKER_LENGTH,
    NEXT_STATE,
    NUM_SIBS,
    RESET,
    SEGMENT_LENGTH,
    SHIFT_STATES,
    STATUS_BUSY,
    STATUS_DONE,
    STATUS_ERROR,
    STATUS_IDLE,
    STATUS_NAMES,
    TCK_PERIOD_PS,
    WINDOW_BASES,
    JtagAgent,
    Request,
    address_of,
    edge_after_update,
    offset_from,
    window_of,
)
from dv.top.run_check import locate
from dv.top.tb_env import (
    CLOCK_PERIOD_PS,
    HALF_PERIOD_PS,
    ApbTransfer,
    RegisterMirror,
    current_cycle,
    edge_time,
    now,
    read_value,
    wait_cycles,
    wait_until,
)
from dv.top.top_tests import SIM_TIMEOUT_MS, BdfTest

# The latency bound of the bridge holds with clk at least four times as fast as tck.
# The testbench clk period is 16 ns, so tck runs at 65 ns wherever the bound is checked.
BOUND_TCK_PERIOD_PS = 65000
BOUND_EDGES = 10

# Decision points lie at the ends of a load, so a TAP reset or key placed this many
# cycles inside the shift takes effect at the end of that load.
SHIFT_MARGIN = 48


class JtagTest(BdfTest):
    """Adds the JTAG agent and drives the TAP from trst_n release on."""

    def build_phase(self):
        super().build_phase()
        self.jtag = JtagAgent("jtag", self)

    async def scenario(self):
        await self.jtag.start(TCK_PERIOD_PS)
        self.progress(f"tck running at {TCK_PERIOD_PS / 1000:g} ns, trst_n released")
        await self.jtag_scenario()
        await self.driver.idle(4)
        self.expect(self.jtag.monitor.edges_checked > 0, "the TAP monitor saw no tck edge")
        self.progress(f"TAP monitor checked tdo_en at {self.jtag.monitor.edges_checked} edges")

    def check_phase(self):
        for message in self.jtag.errors:
            self.fail(f"TAP: {message}")
        super().check_phase()

    async def jtag_scenario(self):
        raise NotImplementedError

    @property
    def driver(self):
        return self.jtag.driver

    @property
    def port(self):
        return self.jtag.port

    @property
    def scoreboard(self):
        return self.env.scoreboard

    def scan_cycles(self):
        """clk cycles that a DR scan of the present network takes, with some slack."""
        ticks = self.port.length + MARKER_LENGTH + 12
        return ticks * self.driver.clock.period_ps // CLOCK_PERIOD_PS

    async def set_tck(self, period_ps):
        self.driver.set_period(period_ps)
        await self.driver.idle(2)

    # Bridge accesses checked against the register mirror

    async def bridge(self, write, addr, data=0, sib=None, label=None, **kwargs):
        if sib is None:
            sib, offset = window_of(addr)
        else:
            offset = offset_from(sib, addr)
        segment = await self.port.access(sib, Request(write, offset, data), **kwargs)
        self.check_bridge(write, address_of(sib, offset), data, segment, label)
        return segment

    async def bridge_read(self, addr, **kwargs):
        return await self.bridge(False, addr, **kwargs)

    async def bridge_write(self, addr, data, **kwargs):
        return await self.bridge(True, addr, data, **kwargs)

    def check_bridge(self, write, addr, data, segment, label=None):
        """Expect the outcome that APB would give and apply an accepted write."""
        label = label or (f"bridge write {data:#010x} to {addr:#06x}" if write
                          else f"bridge read of {addr:#06x}")
        busy = self.scoreboard.mode == "busy"
        transfer = ApbTransfer(write=write, addr=addr, wdata=data, strb=0xF, prot=0,
                               setup_edge=-1)
        expected = self.mirror.predict(transfer, busy)
        status = STATUS_ERROR if expected.pslverr else STATUS_DONE
        self.expect(segment.status == status,
                    f"{label}: status {segment.status_name}, expected {STATUS_NAMES[status]} "
                    f"({'busy' if busy else 'idle'})")
        if not write and segment.status == STATUS_DONE and expected.data is not None:
            self.expect(not (segment.data ^ expected.data) & expected.mask,
                        f"{label}: read {segment.data:#010x}, expected {expected.data:#010x} "
                        f"under mask {expected.mask:#010x}")
        if segment.status == STATUS_DONE:
            self.mirror.apply(transfer, busy)

    # Runs

    async def bridge_start(self):
        """START through the bridge; returns an edge no earlier than the one that took it.

        STATUS is polled over APB until busy shows, which also bounds the START edge for
        the entry check.
        """
        self.mirror.running = True
        self.scoreboard.mode = "busy"
        watcher = cocotb.start_soon(self.watch_busy())
        segment = await self.port.access(0, Request(True, regs.CTRL // 4, regs.START_KEY))
        self.expect(segment.status == STATUS_DONE,
                    f"START through the bridge ended {segment.status_name}")
        return await watcher

    async def watch_busy(self, limit=2000):
        for _ in range(limit):
            transfer = await self.regs.access(False, regs.STATUS)
            if transfer.prdata & regs.STATUS_BUSY:
                self.expect(transfer.prdata & regs.STATUS_FROM_TAP,
                            f"STATUS {transfer.prdata:#x} of a run started through the "
                            "bridge lacks bit 2")
                return transfer.complete_edge
        raise AssertionError(f"STATUS never showed busy in {limit} reads after the bridge START")

    async def finish_run(self, plan, label, tap_started=False):
        """Check a run; bit 2 of STATUS after a TAP-started run is left unchecked."""
        if not tap_started:
            return await self.finish(plan, label)
        self.mirror.IDLE_STATUS_MASK = RegisterMirror.IDLE_STATUS_MASK & ~regs.STATUS_FROM_TAP
        try:
            report = await self.finish(plan, label)
        finally:
            del self.mirror.IDLE_STATUS_MASK
        status = await self.regs.read(regs.STATUS)
        self.progress(f"{label}: STATUS reads {status:#x} after the TAP-started run")
        return report

    def mid_shift(self, anchor, load_timeline, patterns, earliest_edge):
        """First load whose shift middle lies after earliest_edge, and that middle edge."""
        for load in range(patterns):
            edge = anchor + load * load_timeline.period \
                + load_timeline.length * load_timeline.div // 2
            if edge > earliest_edge:
                return load, edge
        raise AssertionError(f"no load of the session shifts after edge {earliest_edge}")

    def expect_shift(self, label, edge, anchor, load_timeline, patterns, load):
        region, found, margin = locate(edge, anchor, load_timeline, patterns)
        self.expect(region == "shift" and found == load and margin >= SHIFT_MARGIN,
                    f"{label}: edge {edge} fell in {region} of load {found}, margin {margin}, "
                    f"planned in the shift of load {load}")

    async def run_session(self, patterns=4, checkpoint=2):
        sessions = [self.session(patterns=patterns, checkpoint=checkpoint)]
        run = Globals(sessions=1, seeds=self.random_seeds(),
                      irq_en=regs.STICKY_DONE | regs.STICKY_ABORTED)
        self.with_goldens(run, sessions)
        await self.program(run, sessions)
        return run, sessions


# TAP instructions


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class TapInstructionTest(JtagTest):
    """IDCODE after both resets, BYPASS for 1111 and every unlisted code, Capture-IR."""

    async def idcode(self, label):
        scan = await self.driver.scan_dr(self.rng.getrandbits(IDCODE_LENGTH), IDCODE_LENGTH)
        self.expect(scan.captured == IDCODE_VALUE,
                    f"{label}: IDCODE {scan.captured:#010x}, expected {IDCODE_VALUE:#010x}")

    async def bypass(self, code):
        await self.driver.scan_ir(code)
        for _ in range(2):
            scan = await self.driver.scan_dr(self.rng.getrandbits(1), 1)
            self.expect(scan.captured == 0,
                        f"instruction {code:04b}: bypass captured {scan.captured}, expected 0")

    async def jtag_scenario(self):
        await self.idcode("after trst_n")
        await self.idcode("second scan after trst_n")
        self.progress("IDCODE read after trst_n, 32 bits long")

        # Shift eight bits through the IR to see its length
        scan = await self.driver.scan("ir", BYPASS << 4 | 0b1001, 2 * IR_LENGTH, marker=False)
        self.expect(scan.captured & 0xF == 0b0101 and scan.captured >> 4 == 0b1001,
                    f"IR shifted out {scan.captured:08b}, expected 0101 then the first four "
                    "bits shifted in")
        self.driver.instruction = BYPASS

        # Check BYPASS for 1111 and every code without an instruction
        unlisted = [code for code in range(16) if code not in (IDCODE, IJTAG, BYPASS)]
        for code in [BYPASS] + unlisted:
            await self.bypass(code)
        self.progress(f"bypass is one bit for 1111 and the {len(unlisted)} unlisted codes")

        # Reset through tms from Run-Test/Idle
        await self.bypass(BYPASS)
        await self.driver.reset_tms()
        await self.idcode("after five tms ones from Run-Test/Idle")

        # Reset through tms from the middle of Shift-DR
        await self.bypass(0b0110)
        lead = [(1, 0), (0, 0), (0, 0), (0, 1), (0, 0), (0, 1)]
        await self.driver.reset_tms(lead=lead)
        await self.idcode("after five tms ones from Shift-DR")

        # Reset with trst_n in the middle of an IJTAG Shift-DR
        await self.port.open_sibs({2, 5})
        await self.driver.run_ticks([(1, 0), (0, 0), (0, 0)] + [(0, 1)] * 20)
        await self.driver.assert_trst()
        await self.driver.idle(3)
        await self.driver.release_trst()
        await self.idcode("after trst_n in Shift-DR")
        await self.port.scan()
        self.progress("IDCODE is back after tms resets and trst_n; SIBs closed")

        # Select IDCODE explicitly and check the IJTAG length with every SIB closed
        await self.driver.scan_ir(IDCODE)
        await self.idcode("after Update-IR of IDCODE")
        await self.port.scan(set())


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class TapPauseTest(JtagTest):
    """IR and DR scans through Pause and Exit2, and Capture straight to Update."""

    def pause_plan(self, register, value, length, split):
        """Ticks of one scan that pauses after split bits and again after the last bit."""
        bits = [(0, 0)] if self.driver.state == RESET else []
        bits += [(1, 0)] + ([(1, 0)] if register == "ir" else []) + [(0, 0), (0, 0)]
        for index in range(length):
            if index == split:
                bits += [(0, 0), (0, 0), (1, 0), (0, 0)]
            last = index in (split - 1, length - 1)
            bits.append((int(last), (value >> index) & 1))
        bits += [(0, 0), (1, 0), (1, 0), (0, 0)]
        return bits

    async def shift_out(self, bits):
        """Bits that tdo gave in the Shift states of a tick plan, first bit lowest."""
        state = self.driver.state
        _, samples = await self.driver.run_ticks(bits)
        shifted = []
        for (tms, _), sample in zip(bits, samples):
            if state in SHIFT_STATES:
                shifted.append(sample)
            state = NEXT_STATE[state][tms]
        return sum(bit << index for index, bit in enumerate(shifted)), len(shifted)

    async def expect_bypass(self, label):
        scan = await self.driver.scan_dr(self.rng.getrandbits(1), 1)
        self.expect(scan.captured == 0, f"{label}: bypass captured {scan.captured}, expected 0")

    async def jtag_scenario(self):
        # Load BYPASS in two parts with a pause between them
        bits = self.pause_plan("ir", BYPASS, IR_LENGTH, 2)
        captured, count = await self.shift_out(bits)
        self.driver.instruction = BYPASS
        self.expect((captured, count) == (IR_CAPTURE, IR_LENGTH),
                    f"paused IR scan gave {captured:04b} in {count} bits, expected "
                    f"{IR_CAPTURE:04b} in {IR_LENGTH}")
        await self.expect_bypass("BYPASS loaded through Pause-IR")

        # Read IDCODE in two parts with a pause between them
        await self.driver.scan_ir(IDCODE)
        bits = self.pause_plan("dr", self.rng.getrandbits(IDCODE_LENGTH), IDCODE_LENGTH, 13)
        captured, count = await self.shift_out(bits)
        self.expect((captured, count) == (IDCODE_VALUE, IDCODE_LENGTH),
                    f"paused DR scan gave {captured:#010x} in {count} bits, expected "
                    f"{IDCODE_VALUE:#010x}")
        self.progress("IR and DR scans held in Pause-IR and Pause-DR kept their data")

        # Go from Capture-DR to Update-DR without a shift, which leaves IDCODE selected
        await self.driver.run_ticks([(1, 0), (0, 0), (1, 0), (1, 0), (0, 0)])
        scan = await self.driver.scan_dr(self.rng.getrandbits(IDCODE_LENGTH), IDCODE_LENGTH)
        self.expect(scan.captured == IDCODE_VALUE,
                    f"IDCODE {scan.captured:#010x} after an empty DR scan")

        # Go from Capture-IR to Update-IR without a shift, which selects the captured code
        await self.driver.run_ticks([(1, 0), (1, 0), (0, 0), (1, 0), (1, 0), (0, 0)])
        self.driver.instruction = IR_CAPTURE
        await self.expect_bypass(f"instruction {IR_CAPTURE:04b} from an empty IR scan")
        await self.driver.reset_tms()
        self.progress("Capture-DR and Capture-IR straight to Update behave as 1149.1 gives")


# IJTAG network


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class IjtagNetworkTest(JtagTest):
    """SIB open and close, DR length with k open SIBs, path changes at Update-DR."""

    async def jtag_scenario(self):
        port = self.port

        # Open every count of SIBs, checking each length with the scan marker
        await port.scan(set())
        lengths = []
        for count in range(NUM_SIBS + 1):
            chosen = set(self.rng.sample(range(NUM_SIBS), count))
            await port.open_sibs(chosen)
            await port.scan()
            lengths.append(NUM_SIBS + SEGMENT_LENGTH * count)
        self.progress(f"DR lengths with 0 to {NUM_SIBS} open SIBs: {lengths}")

        # Close every SIB with a scan of zeros
        await port.scan(set())
        await port.scan()
        self.progress("a scan of zeros closed every SIB")

        # Check that a SIB closing in the same Update-DR still takes its request
        addr = regs.SESSION_BASE + 2 * regs.SESSION_STRIDE + regs.PATTERNS
        data = self.rng.getrandbits(24)
        sib, offset = window_of(addr)
        await port.open_sibs({sib})
        await port.scan(set(), requests={sib: Request(True, offset, data)})
        await self.driver.idle(20)
        await port.open_sibs({sib})
        _, captured = await port.scan()
        self.check_bridge(True, addr, data, captured[sib], "write with its SIB closing")
        await self.regs.read(addr)
        self.progress("a request taken while its SIB closed was performed")

        # Check that a scan of zeros starts no access
        await port.open_sibs({sib, 5})
        await self.bridge_write(regs.TP_CTRL_BASE + regs.TP_STRIDE, self.rng.getrandbits(32))
        before = dict(port.segments[5].__dict__)
        await port.scan(set())
        await self.driver.idle(20)
        await port.open_sibs({5})
        _, captured = await port.scan()
        self.expect(captured[5].__dict__ == before,
                    f"segment 5 changed after a scan of zeros: {captured[5]}")
        self.progress("a scan of zeros left the segment fields alone")

        # Open and close the SIBs one at a time
        for sib in range(NUM_SIBS):
            await port.open_sibs({sib})
            await port.scan()
            await port.open_sibs(set())
            await port.scan()
        self.progress("every SIB opened and closed on its own")


# Update edge


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class UpdateEdgeTest(JtagTest):
    """Instruction, SIBs and segments update at the falling edge in Update-IR or Update-DR.

    A scan that goes from Update-xR straight to Select-DR-Scan sees the new instruction or
    path. With tck slowed down, a request reaches the register file after the rising edge
    that leaves Update-DR and before the falling edge that follows it, and never earlier.
    An update made by that rising edge would raise the bridge request one period later.
    """

    SLOW_TCK_PERIOD_PS = 4_000_000
    REQUESTS = 3

    async def jtag_scenario(self):
        await self.instruction_then_scan()
        await self.sib_then_scan()
        await self.port.ensure_open(window_of(regs.TIMEOUT)[0])
        await self.set_tck(self.SLOW_TCK_PERIOD_PS)
        self.progress(f"tck slowed to {self.SLOW_TCK_PERIOD_PS / 1e6:g} us")
        for index in range(self.REQUESTS):
            await self.request_at_update(index)
        await self.set_tck(TCK_PERIOD_PS)

    @staticmethod
    def shift_ticks(stream, length):
        return [(int(index == length - 1), (stream >> index) & 1) for index in range(length)]

    async def chained_scans(self, register, stream, length, dr_stream, dr_length):
        """Scan register, go from its Update state straight to Select-DR-Scan, scan the DR.

        Returns what the two captures loaded.
        """
        if self.driver.state not in (RESET, IDLE):
            raise RuntimeError(f"chained scans started in state {self.driver.state}")
        ticks = [(0, 0)] if self.driver.state == RESET else []
        ticks += [(1, 0)] + ([(1, 0)] if register == "ir" else []) + [(0, 0), (0, 0)]
        first_capture = len(ticks) - 1
        ticks += self.shift_ticks(stream, length)

        # Exit1 to Update, Update to Select-DR-Scan, then Capture-DR and Shift-DR
        ticks += [(1, 0), (1, 0), (0, 0), (0, 0)]
        second_capture = len(ticks) - 1
        ticks += self.shift_ticks(dr_stream, dr_length)
        ticks += [(1, 0), (0, 0)]
        _, samples = await self.driver.run_ticks(ticks)

        def shifted_out(capture, count):
            bits = samples[capture + 1:capture + 1 + count]
            return sum(bit << index for index, bit in enumerate(bits))

        return shifted_out(first_capture, length), shifted_out(second_capture, dr_length)

    async def instruction_then_scan(self):
        """Each instruction selects its register for a DR scan that follows Update-IR."""
        expected = {IJTAG: (NUM_SIBS, 0), IDCODE: (IDCODE_LENGTH, IDCODE_VALUE), BYPASS: (1, 0)}
        for code in (IJTAG, IDCODE, BYPASS, IJTAG, 0b0110, IDCODE):
            length, value = expected.get(code, expected[BYPASS])
            marker = self.rng.getrandbits(MARKER_LENGTH)
            ir_out, dr_out = await self.chained_scans("ir", code, IR_LENGTH, marker,
                                                      length + MARKER_LENGTH)
            self.driver.instruction = code
            self.expect(ir_out == 0b0101, f"Capture-IR loaded {ir_out:04b} before {code:04b}")
            captured = dr_out & ((1 << length) - 1)
            self.expect(captured == value and dr_out >> length == marker,
                        f"DR scan straight after Update-IR of {code:04b}: captured "
                        f"{captured:#x} and the marker came out as {dr_out >> length:#x}, "
                        f"expected {value:#x} from a {length}-bit register and {marker:#x}")
        self.progress("every DR scan straight after Update-IR used the new instruction")

    async def sib_then_scan(self):
        """A SIB opened in one Update-DR lengthens a DR scan that follows it at once."""
        port = self.port
        await port.select()
        for sib in self.rng.sample(range(NUM_SIBS), 3):
            opening = port.compose({sib}, {})
            length = port.length
            port.open = [index == sib for index in range(NUM_SIBS)]
            marker = self.rng.getrandbits(MARKER_LENGTH)
            _, dr_out = await self.chained_scans("dr", opening, length, marker,
                                                 port.length + MARKER_LENGTH)
            captured = dr_out & ((1 << port.length) - 1)
            bits, segments = port.decode(captured)
            self.expect(bits == [int(index == sib) for index in range(NUM_SIBS)]
                        and dr_out >> port.length == marker,
                        f"DR scan straight after SIB {sib} opened: SIB bits {bits}, marker "
                        f"{dr_out >> port.length:#x}, expected {marker:#x} after "
                        f"{port.length} bits")
            for index, segment in segments.items():
                port.check_capture(index, segment)

            # The second scan shifted zeros, so its Update-DR closed the SIB again
            port.open = [False] * NUM_SIBS
        self.progress("every DR scan straight after Update-DR had the opened segment")

    async def request_at_update(self, index):
        addr = regs.TIMEOUT
        sib, offset = window_of(addr)
        old = self.rng.getrandbits(24)
        new = old ^ (1 + self.rng.getrandbits(23))
        await self.regs.write(addr, old)
        period = self.driver.clock.period_ps
        holder = {}

        def watch(first, ticks):
            update_ps = self.driver.clock.time_of(first + len(ticks) - 1)
            holder["update"] = update_ps
            holder["reads"] = cocotb.start_soon(
                self.read_between(addr, update_ps - 2 * period, update_ps + 2 * period))

        self.scoreboard.mode = "quiet"
        await self.port.scan(requests={sib: Request(True, offset, new)}, on_start=watch)
        reads = await holder["reads"]
        self.scoreboard.mode = "idle"

        # Expect the old value up to the rising edge and the new one before the next edge
        update_ps = holder["update"]
        falling_ps = update_ps + period // 2
        label = f"request {index}"
        early = [read for read in reads if edge_time(read.complete_edge) <= update_ps]
        changed = [position for position, read in enumerate(reads) if read.prdata != old]
        self.expect(early and all(read.prdata == old for read in early),
                    f"{label}: {len(early)} reads up to the rising edge that leaves Update-DR, "
                    f"values {sorted({read.prdata for read in early})}, expected only {old:#x}")
        if not changed:
            self.fail(f"{label}: the write was not performed within two tck periods")
        else:
            landed_ps = edge_time(reads[changed[0]].complete_edge)
            after_ns = (landed_ps - update_ps) / 1000
            self.expect(update_ps < landed_ps < falling_ps,
                        f"{label}: the write showed {after_ns:g} ns after the rising edge that "
                        f"leaves Update-DR, expected before the falling edge "
                        f"{period // 2000} ns after it")
            late = reads[changed[0]:]
            self.expect(all(read.prdata == new for read in late),
                        f"{label}: reads after the write gave "
                        f"{sorted({read.prdata for read in late})}, expected only {new:#x}")
            self.progress(f"{label}: write seen {after_ns:g} ns after the rising edge that "
                          f"leaves Update-DR, {len(reads)} reads around it")

        # Finish the access and check its status
        segment = await self.port.poll(sib)
        self.check_bridge(True, addr, new, segment, f"{label}: write at the update edge")

    async def read_between(self, addr, start_ps, end_ps):
        """Back-to-back APB reads of addr from start_ps until end_ps."""
        await wait_until(start_ps)
        reads = []
        while now() < end_ps:
            reads.append(await self.regs.access(False, addr))
        return reads


# Register access through the bridge


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class BridgeReadTest(JtagTest):
    """Reads in every window through the bridge and over APB give the same answer."""

    PER_WINDOW = 6

    async def jtag_scenario(self):
        p = self.params
        mapped = self.mapped_addresses()
        unmapped = self.unmapped_addresses()

        # Fill the registers and a few goldens with random values
        writable = [addr for addr in mapped if regs.lookup(addr, p).access == regs.RW
                    and not regs.in_golden_window(addr)]
        for addr in self.rng.sample(writable, 40):
            await self.regs.write(addr, self.rng.getrandbits(32))
        goldens = [regs.GOLDEN_BASE + 4 * index for index in range(8)]
        for addr in goldens:
            await self.regs.write(addr, self.rng.getrandbits(32))

        # Read each window through its own SIB
        compared = 0
        for sib in range(NUM_SIBS):
            inside = [addr for addr in mapped if window_of(addr)[0] == sib]
            if sib == GOLDEN_SIB:
                inside = goldens
            chosen = self.rng.sample(inside, min(self.PER_WINDOW, len(inside)))
            chosen += [addr for addr in unmapped if window_of(addr)[0] == sib][:2]
            for addr in chosen:
                compared += await self.compare(sib, addr)
            self.progress(f"window {sib} at {WINDOW_BASES[sib]:#06x}: {len(chosen)} words")

        # Reach past the window, also across the top of the address space
        for sib, addr in ((0, regs.SESSION_BASE), (6, regs.ID), (2, regs.SESSION_BASE + 4),
                          (6, regs.SEED_BASE)):
            compared += await self.compare(sib, addr)
        self.progress(f"{compared} reads agree between APB and the bridge")

    async def compare(self, sib, addr):
        transfer = await self.regs.access(False, addr)
        segment = await self.bridge_read(addr, sib=sib)
        error = segment.status == STATUS_ERROR
        same = error == bool(transfer.pslverr) and (error or segment.data == transfer.prdata)
        self.expect(same, f"{addr:#06x} through SIB {sib}: bridge {segment}, APB data "
                    f"{transfer.prdata:#010x} PSLVERR {transfer.pslverr}")
        return int(same)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class BridgeWriteTest(JtagTest):
    """Writes through the bridge read back over APB, refused writes, segment order."""

    async def jtag_scenario(self):
        p = self.params
        mapped = self.mapped_addresses()

        # Write RW words of every window and read them back over APB
        for sib in range(NUM_SIBS):
            inside = [addr for addr in mapped if window_of(addr)[0] == sib
                      and regs.lookup(addr, p).access == regs.RW]
            for addr in self.rng.sample(inside, min(4, len(inside))):
                data = self.rng.getrandbits(32)
                await self.bridge_write(addr, data)
                readback = await self.regs.read(addr)
                writable = regs.lookup(addr, p).writable
                self.expect(readback == data & writable,
                            f"{addr:#06x}: APB read {readback:#010x} after a bridge write "
                            f"of {data:#010x}")
        self.progress("bridge writes in every window read back over APB")

        # Refuse writes to read-only and unmapped words and to CTRL without a key
        refused = [regs.ID, regs.PARAM2, regs.STATUS, regs.ERROR_INFO, regs.PATTERN_LIVE,
                   regs.result_address(1, regs.LAST_SIG_LO), regs.PARAM4, 0x3C,
                   regs.SESSION_BASE + regs.SESSION_STRIDE * p["NUM_SESSIONS"],
                   regs.GOLDEN_BASE + 8 * p["GOLDEN_DEPTH"],
                   regs.mem_window_address(0, regs.MEM_STATUS),
                   regs.mem_window_address(p["NUM_MEMS"], regs.APPLIED_COLS)]
        for addr in refused:
            segment = await self.bridge_write(addr, self.rng.getrandbits(32))
            self.expect(segment.status == STATUS_ERROR, f"write to {addr:#06x} was not refused")
            await self.regs.read(addr)
        for data in (0x12345678, regs.START_KEY ^ 0x100):
            await self.bridge_write(regs.CTRL, data)
        await self.bridge_write(regs.CTRL, regs.ABORT_KEY)
        await self.regs.read(regs.STATUS)
        await self.regs.read(regs.STICKY)
        self.progress("read-only, unmapped and keyless CTRL writes ended with error")

        # Clear a sticky bit through the bridge
        await self.regs.write(regs.RUN_CFG, 0)
        start_edge = await self.start()
        await self.wait_idle(400)
        result = self.model.run(Globals(sessions=0), [], self.cut_model)
        await self.finish(self.plan(Globals(sessions=0), [], result, start_edge, entered=False),
                          "configuration error")
        await self.bridge_write(regs.STICKY, regs.STICKY_CONFIG_ERROR)
        await self.regs.read(regs.STICKY)
        self.progress("STICKY cleared through the bridge")

        # Serve two requests of one Update-DR in segment order
        await self.set_tck(BOUND_TCK_PERIOD_PS)
        await self.segment_order(write_first=True)
        await self.segment_order(write_first=False)
        await self.set_tck(TCK_PERIOD_PS)

    async def segment_order(self, write_first):
        """Segments 1 and 2 write and read one word; the lower segment goes first."""
        port = self.port
        addr = regs.SESSION_BASE + regs.SESSION_STRIDE + regs.CHECKPOINT
        old = self.rng.getrandbits(24)
        new = old ^ 0x5A5A5A
        await self.regs.write(addr, old)
        await port.open_sibs({1, 2})
        writer, reader = (1, 2) if write_first else (2, 1)
        requests = {writer: Request(True, offset_from(writer, addr), new),
                    reader: Request(False, offset_from(reader, addr))}
        scan, _ = await port.scan(requests=requests)
        _, captured = await port.scan(capture_edge=edge_after_update(scan, 2 * BOUND_EDGES))
        label = "write in segment 1, read in 2" if write_first else "read in segment 1, write in 2"
        for sib in (1, 2):
            self.expect(captured[sib].status == STATUS_DONE,
                        f"{label}: segment {sib} is {captured[sib].status_name} at edge "
                        f"{2 * BOUND_EDGES} after the falling edge in Update-DR")
        seen = captured[reader].data
        expected = new if write_first else old
        self.expect(seen == expected, f"{label}: the read returned {seen:#x}, expected "
                    f"{expected:#x} for segment order")
        self.mirror.apply(ApbTransfer(True, addr, new, 0xF, 0, -1), False)
        readback = await self.regs.read(addr)
        self.expect(readback == new, f"{label}: APB reads {readback:#x}, expected {new:#x}")

        # Bound the first of two requests at ten edges
        requests = {1: Request(False, offset_from(1, addr)),
                    2: Request(False, offset_from(2, addr))}
        scan, _ = await port.scan(requests=requests)
        _, captured = await port.scan(capture_edge=edge_after_update(scan, BOUND_EDGES))
        self.expect(captured[1].status == STATUS_DONE and captured[1].data == new,
                    f"first of two requests at edge {BOUND_EDGES}: {captured[1]}")
        final = await port.poll(2)
        self.expect(final.status == STATUS_DONE and final.data == new,
                    f"second of two requests: {final}")
        self.progress(f"{label}: served in segment order within the bound")


# Runs started through the TAP


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class TapStartTest(JtagTest):
    """START through the bridge marks the run; a TAP reset aborts only such a run."""

    async def jtag_scenario(self):
        await self.tap_reset_abort("trst_n")
        await self.tap_reset_abort("tms")
        await self.apb_run_ignores_tap_reset()

    async def tap_reset_abort(self, kind):
        label = f"TAP-started run aborted by {kind}"
        run, sessions = await self.run_session()
        start_edge = await self.bridge_start()

        # Read STATUS through the bridge and try a write while busy
        segment = await self.bridge_read(regs.STATUS)
        self.expect(segment.status == STATUS_DONE and segment.data & regs.STATUS_BUSY
                    and segment.data & regs.STATUS_FROM_TAP,
                    f"{label}: STATUS through the bridge is {segment}")
        segment = await self.bridge_write(regs.RUN_CFG, 3)
        self.expect(segment.status == STATUS_ERROR, f"{label}: a write while busy ended "
                    f"{segment.status_name}")
        await self.regs.read(regs.RUN_CFG)

        # Reset the TAP in the middle of a load
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        load, target = self.mid_shift(anchor, load_timeline, sessions[0].patterns,
                                      current_cycle() + 40)
        if kind == "trst_n":
            await wait_until(edge_time(target) + 5300)
            await self.driver.assert_trst()
            reset_edge = current_cycle()
            await self.driver.idle(4)
            await self.driver.release_trst()
        else:
            await self.driver.idle_until(edge_time(target - 12))
            entered = await self.driver.reset_tms()
            reset_edge = entered // CLOCK_PERIOD_PS
        self.expect_shift(label, reset_edge, anchor, load_timeline, sessions[0].patterns, load)

        # Expect the abort at the end of that load with source 2
        result = self.model.run(run, sessions, self.cut_model, abort=(0, load, "tap"))
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge, abort=(0, load, False))
        await self.finish_run(plan, label, tap_started=True)
        info = await self.regs.read(regs.ERROR_INFO)
        self.expect((info >> 12) & 3 == regs.ABORT_TAP_RESET,
                    f"{label}: ERROR_INFO {info:#x}, expected abort source 2")
        self.progress(f"{label} at edge {reset_edge} in load {load}")
        await self.regs.write(regs.STICKY, regs.STICKY_MASK)

    async def apb_run_ignores_tap_reset(self):
        label = "APB-started run with TAP resets"
        run, sessions = await self.run_session(patterns=5)
        result = self.model.run(run, sessions, self.cut_model)
        start_edge = await self.start()
        status = await self.regs.read(regs.STATUS)
        self.expect(status & regs.STATUS_BUSY and not status & regs.STATUS_FROM_TAP,
                    f"{label}: STATUS {status:#x}, expected busy without bit 2")
        segment = await self.bridge_read(regs.STATUS)
        self.expect(segment.status == STATUS_DONE and not segment.data & regs.STATUS_FROM_TAP,
                    f"{label}: STATUS through the bridge is {segment}")
        segment = await self.bridge_write(regs.TIMEOUT, 1)
        self.expect(segment.status == STATUS_ERROR, f"{label}: a write while busy ended "
                    f"{segment.status_name}")

        # Pulse trst_n in one load and park the TAP in Test-Logic-Reset in another
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        first, target = self.mid_shift(anchor, load_timeline, sessions[0].patterns,
                                       current_cycle() + 40)
        await wait_until(edge_time(target) + 5300)
        await self.driver.assert_trst()
        await self.driver.idle(4)
        await self.driver.release_trst()
        await self.driver.run_ticks([(0, 0)])
        second, target = self.mid_shift(anchor, load_timeline, sessions[0].patterns,
                                        target + 40)
        await self.driver.idle_until(edge_time(target))
        await self.driver.reset_tms()
        self.progress(f"{label}: trst_n in load {first}, tms reset in load {second}")

        # Expect the run to go to its end
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge)
        await self.finish_run(plan, label)


# Collisions


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class CollisionTest(JtagTest):
    """APB and bridge in one cycle, golden reads against the prefetch, ABORT by bridge."""

    # APB setup edges relative to the first clk edge after Update-DR
    OFFSETS = list(range(-3, 17)) + list(range(18, 46, 4))

    async def jtag_scenario(self):
        await self.same_cycle(bridge_writes=False)
        await self.same_cycle(bridge_writes=True)
        await self.set_tck(BOUND_TCK_PERIOD_PS)
        await self.golden_reads_in_session()
        await self.bridge_abort()
        await self.set_tck(TCK_PERIOD_PS)

    async def same_cycle(self, bridge_writes):
        """Sweep an APB access across the bridge access to one register.

        Both must complete, APB without an extra wait state, and every read must see
        either the old or the new value, never anything else.
        """
        addr = regs.TIMEOUT
        sib, offset = window_of(addr)
        await self.port.ensure_open(sib)
        outcomes = []
        for offset_edges in self.OFFSETS:
            old = self.rng.getrandbits(24)
            new = old ^ (1 + self.rng.getrandbits(23))
            await self.regs.write(addr, old)
            holder = {}

            def launch(first, bits):
                update_ps = self.driver.clock.time_of(first + len(bits) - 1)
                edge = -(-update_ps // CLOCK_PERIOD_PS) + offset_edges
                access = self.regs.access(not bridge_writes, addr, new, at_edge=edge)
                holder["task"] = cocotb.start_soon(access)

            if bridge_writes:
                self.scoreboard.mode = "quiet"
            request = Request(bridge_writes, offset, new)
            await self.port.scan(requests={sib: request}, on_start=launch)
            segment = await self.port.poll(sib)
            transfer = await holder["task"]
            self.scoreboard.mode = "idle"

            # Check both sides
            seen = transfer.prdata if bridge_writes else segment.data
            label = f"APB {'read' if bridge_writes else 'write'} at offset {offset_edges}"
            self.expect(segment.status == STATUS_DONE, f"{label}: bridge ended {segment}")
            self.expect(not transfer.pslverr and transfer.waits == 1,
                        f"{label}: APB PSLVERR {transfer.pslverr}, {transfer.waits} wait states")
            self.expect(seen in (old, new), f"{label}: read {seen:#x}, neither old {old:#x} "
                        f"nor new {new:#x}")
            outcomes.append((offset_edges, "new" if seen == new else "old"))
            if bridge_writes:
                self.mirror.apply(ApbTransfer(True, addr, new, 0xF, 0, -1), False)
            await self.regs.read(addr)
        kind = "bridge write against APB read" if bridge_writes else \
            "bridge read against APB write"
        seen_new = [offset for offset, outcome in outcomes if outcome == "new"]
        seen_old = [offset for offset, outcome in outcomes if outcome == "old"]
        self.expect(seen_new and seen_old,
                    f"{kind}: outcomes {outcomes} do not cross the bridge access")
        first, last = (seen_old, seen_new) if bridge_writes else (seen_new, seen_old)
        self.progress(f"{kind}: APB offsets {min(first)} to {max(first)} came first, "
                      f"{min(last)} to {max(last)} after the bridge")

    async def golden_reads_in_session(self):
        """Bridge reads of goldens aimed at the prefetch edges of a session."""
        patterns = 24
        run, sessions = await self.run_session(patterns=patterns, checkpoint=1)
        result = self.model.run(run, sessions, self.cut_model)
        await self.port.open_sibs({6})
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        leads = list(range(0, 48, 4))
        reads = 0
        for load in range(patterns):
            prefetch = anchor + load * load_timeline.period + load_timeline.golden_prefetch()
            lead = leads[reads % len(leads)]
            target = edge_time(prefetch - lead)
            if target < now() + self.scan_cycles() * CLOCK_PERIOD_PS:
                continue
            entry = self.rng.randrange(patterns)
            addr = regs.GOLDEN_BASE + 8 * entry
            segment = await self.bridge_read(addr, bound=BOUND_EDGES, update_after_ps=target)
            self.expect(segment.status == STATUS_DONE and segment.data == run.goldens[entry],
                        f"golden {entry} read {lead} cycles before the prefetch of window "
                        f"{load}: {segment}")
            reads += 1
        self.expect(reads >= 8, f"only {reads} golden reads fitted in the session")
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge)
        await self.finish(plan, "session with golden reads")
        self.progress(f"{reads} golden reads during the session ended within "
                      f"{BOUND_EDGES} edges")

    async def bridge_abort(self):
        label = "ABORT through the bridge"
        run, sessions = await self.run_session(patterns=4)
        await self.port.open_sibs({0})
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        earliest = current_cycle() + self.scan_cycles() + 20
        load, target = self.mid_shift(anchor, load_timeline, sessions[0].patterns, earliest)
        holder = {}

        def note(first, bits):
            holder["update"] = self.driver.clock.time_of(first + len(bits) - 1)

        segment = await self.bridge_write(regs.CTRL, regs.ABORT_KEY, bound=BOUND_EDGES,
                                          update_after_ps=edge_time(target - 20), on_start=note)
        self.expect(segment.status == STATUS_DONE, f"{label}: ended {segment.status_name}")

        # Expect Update-DR and the end of the access inside the shift of one load
        update_edge = holder["update"] // CLOCK_PERIOD_PS
        end_edge = (holder["update"] + BOUND_EDGES * self.driver.clock.period_ps) \
            // CLOCK_PERIOD_PS + 1
        for edge in (update_edge, end_edge):
            self.expect_shift(label, edge, anchor, load_timeline, sessions[0].patterns, load)
        result = self.model.run(run, sessions, self.cut_model, abort=(0, load, "key"))
        await self.wait_idle(self.run_cycles(run, sessions))
        plan = self.plan(run, sessions, result, start_edge, abort=(0, load, False))
        await self.finish(plan, label)
        self.progress(f"{label} between edges {update_edge} and {end_edge}, in load {load}")


# Resets during bridge accesses


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class BridgeResetTest(JtagTest):
    """trst_n and rst_n in the middle of bridge accesses."""

    TRST_DELAYS_PS = (3000, 20000, 45000, 70000, 110000, 180000, 300000, 520000)

    async def jtag_scenario(self):
        for index, delay in enumerate(self.TRST_DELAYS_PS):
            await self.trst_during_access(delay, write=bool(index % 2))
        await self.set_tck(BOUND_TCK_PERIOD_PS)
        await self.rst_during_access(write=False)
        await self.rst_during_access(write=True)
        await self.rst_during_access(write=False, before_request=True)
        await self.set_tck(TCK_PERIOD_PS)

    async def trst_during_access(self, delay_ps, write):
        """Drop an access with trst_n; the next request gets its own answer."""
        dropped_addr = regs.SEED_BASE + 8 * 2
        later_addr = regs.SEED_BASE + 8 * 5
        old = self.rng.getrandbits(32)
        await self.regs.write(dropped_addr, old)
        await self.regs.write(later_addr, old ^ 0xFFFF0000)
        sib, offset = window_of(dropped_addr)
        await self.port.ensure_open(sib)
        new = self.rng.getrandbits(32)
        scan, _ = await self.port.scan(requests={sib: Request(write, offset, new)})
        await wait_until(scan.update_ps + delay_ps)
        await self.driver.assert_trst()
        await self.driver.idle(2)
        await self.driver.release_trst()
        label = f"trst_n {delay_ps / 1000:g} ns after Update-DR of a " + \
            ("write" if write else "read")

        # Read IDCODE, then the later request through a reopened SIB
        scan = await self.driver.scan_dr(0, IDCODE_LENGTH)
        self.expect(scan.captured == IDCODE_VALUE, f"{label}: IDCODE {scan.captured:#x}")
        segment = await self.bridge_read(later_addr, label=f"{label}: later read")

        # A dropped write may or may not have been performed
        if write:
            self.scoreboard.mode = "quiet"
            value = await self.regs.read(dropped_addr)
            self.scoreboard.mode = "idle"
            self.expect(value in (old, new), f"{label}: the word reads {value:#x}, neither "
                        f"{old:#x} nor {new:#x}")
            self.mirror.apply(ApbTransfer(True, dropped_addr, value, 0xF, 0, -1), False)
            performed = "performed" if value == new else "not performed"
        else:
            performed = "a read"
        self.progress(f"{label}: later read {segment.status_name}, dropped access {performed}")

    async def rst_during_access(self, write, before_request=False):
        """Hold rst_n low across an access; it ends with error after the release."""
        dut = cocotb.top
        addr = regs.RUN_CFG if write else regs.ID
        sib, offset = window_of(addr)
        await self.port.ensure_open(sib)
        request = Request(write, offset, 0x5 if write else self.rng.getrandbits(32))
        label = f"rst_n {'before' if before_request else 'during'} a bridge " + \
            ("write" if write else "read")

        # Assert rst_n just after Update-DR, or before the request
        if before_request:
            await self.assert_reset()
        scan, _ = await self.port.scan(requests={sib: request})
        if not before_request:
            await Timer(3000, unit="ps")
            await self.assert_reset()

        # Expect busy while rst_n is low, and a second request to be ignored
        for _ in range(2):
            _, captured = await self.port.scan()
            self.expect(captured[sib].status == STATUS_BUSY,
                        f"{label}: {captured[sib]} while rst_n is low")
        other = Request(not write, (offset + 3) & 0xFF, self.rng.getrandbits(32))
        await self.port.scan(requests={sib: other}, busy_held=True)
        _, captured = await self.port.scan()

        # Release and capture at the bound after the third clk edge
        await wait_until(edge_time(current_cycle() + 1) + HALF_PERIOD_PS + 2000)
        dut.rst_n.value = 1
        third = current_cycle() + 3
        bound_edge = self.driver.clock.edges_after(edge_time(third), BOUND_EDGES)
        _, captured = await self.port.scan(capture_edge=bound_edge)
        segment = captured[sib]
        self.expect(segment.status == STATUS_ERROR,
                    f"{label}: {segment} at the tenth tck edge after clk edge {third}")
        if segment.status == STATUS_BUSY:
            segment = await self.port.poll(sib)

        # Check the registers and a clean access after the release
        await self.regs.read(regs.RUN_CFG)
        read = await self.bridge_read(regs.ID, label=f"{label}: read after release")
        write_after = await self.bridge_write(regs.RUN_CFG, 0x2, label=f"{label}: write after")
        await self.regs.read(regs.RUN_CFG)
        self.progress(f"{label}: ended {segment.status_name}, then {read.status_name} and "
                      f"{write_after.status_name}")

    async def assert_reset(self):
        cocotb.top.rst_n.value = 0
        self.mirror.reset()
        self.scoreboard.mode = "idle"
        await wait_cycles(1)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class BridgeBothResetsTest(JtagTest):
    """rst_n and trst_n together after the register file has taken a bridge access and
    before the next tck edge, then later accesses within their bound."""

    # Offset of the rising tck edge that raises the request from the clk edge before it,
    # clk cycles both resets are held and which reset is released first. At these offsets
    # the fourth clk edge after the request, at which the register file takes the access,
    # comes before the resets.
    CASES = ((6000, 10, "rst_n"), (9000, 16, "trst_n"), (12000, 20, "rst_n"),
             (15000, 13, "trst_n"))
    RESET_DELAY_PS = 60000

    async def jtag_scenario(self):
        await self.set_tck(BOUND_TCK_PERIOD_PS)
        for index, (phase_ps, hold, first) in enumerate(self.CASES):
            await self.resets_after_take(phase_ps, hold, first, write=bool(index % 2))
        await self.set_tck(TCK_PERIOD_PS)

    def update_at_phase(self, phase_ps):
        """Time of a coming rising tck edge that the next DR scan can leave Update-DR at,
        as close as the tck period allows to phase_ps after a clk edge."""
        clock = self.driver.clock
        bits, _ = self.driver.scan_plan("dr", 0, self.port.length + MARKER_LENGTH)
        earliest = clock.edge + len(bits) + 2
        steps = CLOCK_PERIOD_PS // 1000 + 1

        def distance(edge):
            offset = (clock.time_of(edge) - phase_ps) % CLOCK_PERIOD_PS
            return min(offset, CLOCK_PERIOD_PS - offset)

        best = min(range(earliest, earliest + steps), key=distance)
        return clock.time_of(best)

    async def resets_after_take(self, phase_ps, hold, first, write):
        dut = cocotb.top
        addr = regs.IRQ_EN if write else regs.ID
        sib, offset = window_of(addr)
        data = (self.rng.getrandbits(32) | 1) if write else 0
        kind = f"write of {data:#010x} to IRQ_EN" if write else "read of ID"
        label = f"both resets after a bridge {kind}"

        # Request the access at the chosen tck phase
        await self.port.ensure_open(sib)
        await self.port.select()
        update_ps = self.update_at_phase(phase_ps)
        scan, _ = await self.port.scan(requests={sib: Request(write, offset, data)},
                                       update_after_ps=update_ps - 1000)
        seen_ps = scan.update_ps % CLOCK_PERIOD_PS
        self.expect(scan.update_ps == update_ps and abs(seen_ps - phase_ps) <= 500,
                    f"{label}: request raised at {scan.update_ps} ps, {seen_ps} ps after a clk "
                    f"edge, planned at {update_ps} ps near {phase_ps} ps")
        label += f" at tck phase {seen_ps / 1000:g} ns"

        # Drop both resets together before the next rising tck edge
        await wait_until(scan.update_ps + self.RESET_DELAY_PS)
        self.expect(self.driver.clock.last_rise_ps == scan.update_ps,
                    f"{label}: a rising tck edge came between the request and the resets")
        dut.rst_n.value = 0
        reset_ps = now()
        self.mirror.reset()
        self.scoreboard.mode = "idle"
        await self.driver.assert_trst()

        # Hold both low with both clocks running, then release them one after the other
        await wait_until(reset_ps + hold * CLOCK_PERIOD_PS)
        if first == "trst_n":
            await self.driver.release_trst()
            released_ps = now()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        if first == "rst_n":
            released_ps = now()
            await self.driver.release_trst()
        self.progress(f"{label}: both resets low at {reset_ps} ps, "
                      f"{(reset_ps - scan.update_ps) / 1000:g} ns after the request, {first} "
                      f"released first after {(released_ps - reset_ps) / CLOCK_PERIOD_PS:.1f} "
                      "clk cycles")

        # Expect IRQ_EN at its reset value and every later access within its bound
        await self.bridge_read(regs.IRQ_EN, bound=BOUND_EDGES, label=f"{label}: read of IRQ_EN")
        value = self.rng.getrandbits(32) | 1
        await self.bridge_write(regs.IRQ_EN, value, bound=BOUND_EDGES,
                                label=f"{label}: write of {value:#010x} to IRQ_EN")
        await self.bridge_read(regs.ID, bound=BOUND_EDGES, label=f"{label}: read of ID")
        await self.bridge_read(regs.IRQ_EN, bound=BOUND_EDGES,
                               label=f"{label}: read of IRQ_EN after the write")
        readback = await self.regs.read(regs.IRQ_EN)
        self.progress(f"{label}: later bridge accesses within {BOUND_EDGES} tck edges, IRQ_EN "
                      f"{readback:#x} over APB")


# Each reset alone


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class ResetAloneTest(JtagTest):
    """rst_n, trst_n and the TMS reset each alone, in APB traffic, in a bridge access and in a
    run, then an access on each port in the first cycle after the reset."""

    QUIET_OUTPUTS = ("PREADY", "PSLVERR", "PRDATA", "chan_strobe", "chan_out", "cut_se",
                     "cut_si", "cut_test_mode", "cut_tp_ctrl_en", "cut_tp_obs_en", "rst_req", "irq")
    TRAFFIC_ADDRESSES = (regs.TIMEOUT, regs.RUN_CFG, regs.SHIFT_CFG, regs.IRQ_EN,
                         regs.SEED_BASE + 8, regs.STICKY)

    async def jtag_scenario(self):
        await self.tap_reset_in_traffic("trst_n")
        await self.tap_reset_in_traffic("tms")
        await self.tms_during_bridge_access(write=True)
        await self.tms_during_bridge_access(write=False)
        await self.rst_in_apb_access(write=False)
        await self.rst_in_apb_access(write=True)
        await self.rst_in_topup_run()

    # Port sampling

    def quiet_outputs(self):
        """Outputs that rst_n holds low, with their present values where not zero."""
        dut = cocotb.top
        values = {name: read_value(getattr(dut, name)) for name in self.QUIET_OUTPUTS}
        return {name: value for name, value in values.items() if value}

    async def watch_tdo(self, label, problems):
        """Sample tdo and tdo_en at every tck edge until trst_n rises."""
        dut = cocotb.top
        edges = 0
        while not read_value(dut.trst_n):
            await dut.tck.value_change
            await ReadOnly()
            if read_value(dut.trst_n):
                break
            edges += 1
            if read_value(dut.tdo_en) or read_value(dut.tdo):
                problems.append(f"{label}: tdo_en {read_value(dut.tdo_en)} and tdo "
                                f"{read_value(dut.tdo)} at {now()} ps with trst_n low")
        return edges

    async def apb_traffic(self, stop):
        """Random reads and writes of RW registers until stop is set."""
        count = 0
        while not stop.is_set():
            addr = self.rng.choice(self.TRAFFIC_ADDRESSES)
            if self.rng.random() < 0.5 and addr != regs.STICKY:
                await self.regs.write(addr, self.rng.getrandbits(32))
            else:
                await self.regs.read(addr)
            count += 1
        return count

    def first_edge_after(self, time_ps):
        return -(-time_ps // CLOCK_PERIOD_PS)

    async def first_accesses(self, label, release=None):
        """IDCODE scan from the next tck falling edge and an APB read in the first full clk
        cycle after it, then a bridge read. release runs at that falling edge."""
        holder = {}

        def launch(first, bits):
            if release is not None:
                release()
            edge = self.first_edge_after(now()) + 1
            holder["edge"] = edge
            holder["task"] = cocotb.start_soon(self.regs.access(False, regs.TIMEOUT, at_edge=edge))

        scan = await self.driver.scan_dr(0, IDCODE_LENGTH, on_start=launch)
        self.expect(scan.captured == IDCODE_VALUE,
                    f"{label}: IDCODE scan from the first tck cycle captured {scan.captured:#x}")
        transfer = await holder["task"]
        self.expect(transfer.setup_edge == holder["edge"],
                    f"{label}: APB setup at edge {transfer.setup_edge}, planned {holder['edge']}")
        segment = await self.bridge_read(regs.TIMEOUT, label=f"{label}: bridge read after")
        self.progress(f"{label}: IDCODE from the first tck cycle, APB read with setup edge "
                      f"{transfer.setup_edge} ({transfer.waits} wait states), bridge read "
                      f"{segment.status_name}")

    # TAP resets

    async def tap_reset_in_traffic(self, kind):
        """A TAP reset from Shift-DR while APB traffic runs; APB must not notice it."""
        dut = cocotb.top
        label = f"{kind} in APB traffic"
        problems = []
        stop = Event()
        traffic = cocotb.start_soon(self.apb_traffic(stop))
        await self.driver.idle(2)

        # Shift the IDCODE register, so tdo_en is high when the reset comes
        lead = ([(0, 0)] if self.driver.state == "test-logic-reset" else []) + \
            [(1, 0), (0, 0), (0, 0)] + [(0, 1)] * 8
        if kind == "trst_n":
            shifting = cocotb.start_soon(self.driver.run_ticks(lead + [(0, 1)] * 8))
            await RisingEdge(dut.tdo_en)
            await Timer(3 * self.driver.clock.period_ps + 11000, unit="ps")
            self.expect(read_value(dut.tdo_en) == 1, f"{label}: tdo_en is low in Shift-DR")
            dut.trst_n.value = 0
            self.driver.enter_reset()
            start_ps = now()
            await ReadOnly()
            at_once = (read_value(dut.tdo_en), read_value(dut.tdo))
            watcher = cocotb.start_soon(self.watch_tdo(label, problems))
            await shifting
            await self.driver.idle(4)
        else:
            start_ps = await self.driver.reset_tms(lead=lead)
            self.expect(start_ps is not None, f"{label}: Test-Logic-Reset not reached")
            at_once = None
            await self.driver.idle(4)

        # Stop the traffic and count the accesses that the reset overlapped
        stop.set()
        count = await traffic
        reset_edge = start_ps // CLOCK_PERIOD_PS
        overlapped = [t for t in self.scoreboard.transfers
                      if t.setup_edge <= reset_edge + 8 and t.complete_edge >= reset_edge - 8]
        self.expect(len(overlapped) >= 2, f"{label}: only {len(overlapped)} APB accesses near "
                    f"the reset at edge {reset_edge}")

        # Release trst_n with the first tick of the next scan, or leave Test-Logic-Reset
        if kind == "trst_n":
            await self.first_accesses(label, release=lambda: setattr(dut.trst_n, "value", 1))
            edges = await watcher
            self.expect(edges >= 8, f"{label}: tdo checked at only {edges} tck edges")
            self.progress(f"{label}: tdo_en and tdo {at_once} as trst_n fell, low at {edges} "
                          "tck edges")
        else:
            await self.first_accesses(label)
        for problem in problems:
            self.fail(problem)
        self.progress(f"{label}: {count} APB accesses, {len(overlapped)} of them within 8 "
                      f"cycles of the reset, every one checked")

    async def tms_during_bridge_access(self, write):
        """Drop a bridge access with the TMS reset; the next request gets its own answer."""
        dropped_addr = regs.SEED_BASE + 8 * 3
        later_addr = regs.SEED_BASE + 8 * 6
        old = self.rng.getrandbits(32)
        await self.regs.write(dropped_addr, old)
        await self.regs.write(later_addr, old ^ 0x0000FFFF)
        sib, offset = window_of(dropped_addr)
        await self.port.ensure_open(sib)
        new = self.rng.getrandbits(32)
        label = f"TMS reset after Update-DR of a bridge {'write' if write else 'read'}"
        scan, _ = await self.port.scan(requests={sib: Request(write, offset, new)})
        entered = await self.driver.reset_tms()
        self.expect(entered is not None and entered - scan.update_ps < 6 * TCK_PERIOD_PS,
                    f"{label}: Test-Logic-Reset at {entered} ps, Update-DR at {scan.update_ps} ps")

        # Expect the segment back to idle with every field zero once reopened
        await self.first_accesses(label)
        await self.port.ensure_open(sib)
        _, captured = await self.port.scan()
        segment = captured[sib]
        self.expect(segment.status == STATUS_IDLE and not segment.data and not segment.offset,
                    f"{label}: segment {sib} captured {segment} after the reset")
        later = await self.bridge_read(later_addr, label=f"{label}: later read")

        # A dropped write may or may not have been performed
        performed = "a read"
        if write:
            self.scoreboard.mode = "quiet"
            value = await self.regs.read(dropped_addr)
            self.scoreboard.mode = "idle"
            self.expect(value in (old, new), f"{label}: the word reads {value:#x}, neither "
                        f"{old:#x} nor {new:#x}")
            self.mirror.apply(ApbTransfer(True, dropped_addr, value, 0xF, 0, -1), False)
            performed = "performed" if value == new else "not performed"
        self.progress(f"{label}: later read {later.status_name}, dropped access {performed}")

    # Clock-side reset

    async def hold_reset(self, label, cycles, during=None):
        """Hold rst_n low for cycles from the present falling edge and check the ports at
        every falling edge; during runs on the TAP side meanwhile."""
        dut = cocotb.top
        dut.rst_n.value = 0
        self.mirror.reset()
        self.scoreboard.mode = "idle"
        reset_edge = current_cycle()
        await ReadOnly()
        loud = self.quiet_outputs()
        self.expect(not loud, f"{label}: {loud} just after rst_n fell")
        task = cocotb.start_soon(during()) if during is not None else None
        for _ in range(cycles):
            await wait_cycles(1)
            loud = self.quiet_outputs()
            if loud:
                self.fail(f"{label}: {loud} at edge {current_cycle()} with rst_n low")
                break
            if task is not None and task.done() and current_cycle() > reset_edge + 8:
                break
        result = await task if task is not None else None
        pulses = [self.env.cut.pulses(d, reset_edge + 1, current_cycle())
                  for d in range(self.params["NUM_DOMAINS"])]
        every = list(range(reset_edge + 1, current_cycle() + 1))
        self.expect(all(p == every for p in pulses),
                    f"{label}: cut_clk did not follow clk with rst_n low")
        return reset_edge, result

    async def rst_in_apb_access(self, write):
        """rst_n half a cycle into the access phase of an APB access."""
        dut = cocotb.top
        label = f"rst_n in the access phase of an APB {'write' if write else 'read'}"
        old = self.rng.getrandbits(24) | 1
        new = old ^ 0x00F0F0
        await self.regs.write(regs.TIMEOUT, old)
        setup = current_cycle() + 3
        self.scoreboard.mode = "quiet"
        task = cocotb.start_soon(self.regs.access(write, regs.TIMEOUT, new, at_edge=setup))
        await RisingEdge(dut.PENABLE)
        await FallingEdge(dut.clk)
        phase = tuple(read_value(getattr(dut, name)) for name in ("PSEL", "PENABLE", "PREADY"))
        self.expect(phase == (1, 1, 0), f"{label}: PSEL, PENABLE and PREADY are {phase} at "
                    f"the reset, expected the access phase before PREADY")
        reset_edge, _ = await self.hold_reset(label, 6)
        self.scoreboard.mode = "quiet"
        dut.rst_n.value = 1
        release = current_cycle()

        # Expect the access refused in the first cycle after the release and never performed
        transfer = await task
        self.scoreboard.mode = "idle"
        self.expect(transfer.complete_edge == release + 3,
                    f"{label}: PREADY at edge {transfer.complete_edge - 1}, expected edge "
                    f"{release + 2} after rst_n released after edge {release}")
        self.expect(transfer.pslverr and transfer.prdata == 0,
                    f"{label}: completed with PSLVERR {transfer.pslverr} and PRDATA "
                    f"{transfer.prdata:#x}, expected PSLVERR 1 and PRDATA 0")
        value = await self.regs.read(regs.TIMEOUT)
        self.expect(value == 0, f"{label}: TIMEOUT reads {value:#x} after the reset, expected "
                    "the reset value 0")
        self.progress(f"{label}: reset at edge {reset_edge}, released after edge {release}, "
                      f"access refused at edge {transfer.complete_edge}, TIMEOUT {value:#x}")

        # Access each port in the first cycle after the release
        await self.regs.read(regs.ID, at_edge=current_cycle() + 2)
        await self.read_everything()

    async def rst_in_topup_run(self):
        """rst_n in the load of a top-up run with the TAP in use, then each port at once."""
        dut = cocotb.top
        label = "rst_n in a top-up run"
        sessions = [self.session(mode=regs.MODE_TOPUP, patterns=4, checkpoint=0)]
        run = Globals(sessions=1, seeds=self.random_seeds(), irq_en=regs.STICKY_MASK)
        words = [[self.rng.getrandbits(self.params["NUM_CHANNELS"]) for _ in range(64 + 512)]
                 for _ in range(6)]
        await self.program(run, sessions)
        self.env.channels.arm(words)
        start_edge = await self.start()
        on_edge = await self.wait_test_mode(start_edge)
        anchor = await self.next_pulse(on_edge)
        load_timeline = timeline.LoadTimeline.for_session(run, sessions[0], self.params)
        target = anchor + load_timeline.period + load_timeline.length * load_timeline.div // 2
        await wait_until(edge_time(target) + HALF_PERIOD_PS)
        strobes = self.env.cut["chan_strobe"].bit_edges(0, True, edge_time(anchor))
        self.expect(len(strobes) >= load_timeline.length // 2,
                    f"{label}: only {len(strobes)} strobes before the reset")

        # Scan IDCODE while rst_n is low, because the TAP side runs on
        async def idcode():
            await self.driver.scan_ir(IDCODE)
            return await self.driver.scan_dr(0, IDCODE_LENGTH)

        reset_edge, scan = await self.hold_reset(label, 400, during=idcode)
        self.env.channels.disarm()
        self.expect(scan.captured == IDCODE_VALUE,
                    f"{label}: IDCODE scan with rst_n low captured {scan.captured:#x}")
        low_strobes = self.env.cut["chan_strobe"].bit_edges(0, True, edge_time(reset_edge) + 1)
        self.expect(not low_strobes, f"{label}: chan_strobe rose at {low_strobes[:3]} ps")

        # Release at a tck falling edge and access each port in its first cycle
        await self.port.select()
        holder = {}

        def release(first, bits):
            dut.rst_n.value = 1
            holder["release"] = current_cycle()
            edge = holder["release"] + 2
            holder["task"] = cocotb.start_soon(self.regs.access(False, regs.STICKY, at_edge=edge))

        sib, offset = window_of(regs.STATUS)
        await self.port.ensure_open(sib)
        scan, _ = await self.port.scan(requests={sib: Request(False, offset, 0)}, on_start=release)
        transfer = await holder["task"]
        _, captured = await self.port.scan(capture_edge=scan.update_edge + BOUND_EDGES)
        segment = captured[sib]
        if segment.status == STATUS_BUSY:
            segment = await self.port.poll(sib)
        self.check_bridge(False, regs.STATUS, 0, segment, f"{label}: bridge read of STATUS "
                          "requested from the first tck cycle")
        self.expect(transfer.waits == 1 and transfer.prdata == 0,
                    f"{label}: APB read of STICKY with setup edge {transfer.setup_edge} "
                    f"(release {holder['release']}): {transfer.waits} wait states, "
                    f"{transfer.prdata:#x}")
        await self.read_everything()
        self.progress(f"{label}: reset at edge {reset_edge} in load 1, IDCODE with rst_n low, "
                      f"APB read at edge {transfer.setup_edge} and bridge read "
                      f"{segment.status_name} after the release")
