# Streaming scan tests on two dies

import random
import time
import zlib
from dataclasses import replace

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import Combine, FallingEdge, RisingEdge, Timer

from dv.model import config_check, regs, stream, timeline
from dv.model.adapters import SweepCutAdapter
from dv.model.cut_sim import SweepCutModel
from dv.model.lbist_model import LbistModel, RunResult
from dv.model.mbist import READ, SHIFT, WRITE, Collar, CollarConfig, MbistModel
from dv.model.regs import Globals, ResultRecord, Session, StreamConfig
from dv.top.builds import STREAM_BUILDS
from dv.top.checked_test import CheckedTest
from dv.top.jtag_agent import (BYPASS, IDCODE, IDCODE_LENGTH, IDCODE_VALUE, IJTAG, NUM_SIBS,
                               STATUS_DONE, TCK_PERIOD_PS, JtagAgent, JtagDriver, JtagMonitor,
                               Request, window_of)
from dv.top.mbist_agent import BusMonitor, MemoryPorts
from dv.top.mbist_tests import MATS_PLUS, TEST, MbistTest, memory_pulse_edges, stuck
from dv.top.stream_env import PERIOD_PS, EdgeLog, StreamEnv, now

SIM_TIMEOUT_MS = 40
POLL_CYCLES = 64
ENABLE_LIMIT = 64
TX_DRAIN_PACKETS = 16
FIELD_INIT = 4

# Pulse program of four capture slots: domain 0 in slots 0 and 1, domain 1 in 2 and 3
FOUR_SLOTS = dict(pulse_count=[2] * 8, pulse_start=[2 * (d % 2) for d in range(8)])


# Configurations of the node


def receive_only(offset=0, packet_cycles=1):
    return StreamConfig(source=1, node_enable=1, receive=1, offset=offset,
                        packet_cycles=packet_cycles)


def transmit_only(offset=0, packet_cycles=1):
    return StreamConfig(source=1, node_enable=1, transmit=1, offset=offset,
                        packet_cycles=packet_cycles)


def both_parts(offset=0, packet_cycles=1):
    return StreamConfig(source=1, node_enable=1, receive=1, transmit=1, offset=offset,
                        packet_cycles=packet_cycles)


def die_parts(channels):
    """Bits of each die's part, from the channels of both dies or of one build on both."""
    pair = (channels, channels) if isinstance(channels, int) else tuple(channels)
    return tuple(count + 1 for count in pair)


def shared_packet(channels, width):
    """Packet cycles of two parts side by side."""
    return -(-sum(die_parts(channels)) // width)


def topup_layout(channels, width):
    """Both dies receive, die 0 at bit 0 and die 1 after it."""
    packet_cycles = shared_packet(channels, width)
    return [receive_only(0, packet_cycles),
            receive_only(die_parts(channels)[0], packet_cycles)], packet_cycles


def mixed_layout(channels, width):
    """Die 0 transmits at bit 0, die 1 receives after it."""
    packet_cycles = shared_packet(channels, width)
    return [transmit_only(0, packet_cycles),
            receive_only(die_parts(channels)[0], packet_cycles)], packet_cycles


def spanning_layouts(channels, width):
    """Die 1 receives and die 0 transmits right after it, with the first bus cycle ending
    inside die 1's in part and then inside die 0's out part."""
    part = channels + 1
    split = part // 2
    packet_cycles = -(-(width + 2 * part - split) // width)
    return [([transmit_only(width - split + part, packet_cycles),
              receive_only(width - split, packet_cycles)], packet_cycles),
            ([transmit_only(width - split, packet_cycles),
              receive_only(width - split - part, packet_cycles)], packet_cycles)]


class RunPlan:
    """What one die runs and what the model expects of it."""

    def __init__(self, die, run, sessions, config, result):
        self.die = die
        self.run = run
        self.sessions = sessions
        self.config = config
        self.result = result
        self.start_edge = None
        self.words = []
        self.packets = []


class DieSetup:
    """Parameters, CUT model and reference model of one die's build."""

    def __init__(self, build):
        self.build = build
        self.params = build.params()
        p = self.params
        sweep = SweepCutModel(p["NUM_CHAINS"], p["MAX_CHAIN_LEN"], p["NUM_DOMAINS"],
                              p["NUM_TP_CTRL"], p["NUM_TP_OBS"], build.cut_unequal,
                              build.cut_x_cell)
        self.cut_model = SweepCutAdapter(sweep)
        self.model = LbistModel({**p, **self.cut_model.model_params()})
        self.channels = p["NUM_CHANNELS"]


class StreamTest(CheckedTest):
    """Brings both dies out of reset and runs the scenario of a subclass.

    Each die has a setup of its own, and on a bench of one build both dies share one. A test
    that takes every size from the die it works on sets PER_DIE and may run on a bench of
    two builds. The others use params, model, cut_model and channels, which refuse to
    answer there.
    """

    PER_DIE = False

    def build_phase(self):
        super().build_phase()
        self.build = STREAM_BUILDS[cocotb.plusargs["bdf_build"]]
        first = DieSetup(self.build.dies[0])
        self.setups = [first, DieSetup(self.build.dies[1]) if self.build.mixed else first]
        self.env = StreamEnv("env", self)
        self.rng = random.Random(zlib.crc32(type(self).__name__.encode()))
        self.die_channels = tuple(setup.channels for setup in self.setups)
        self.width = first.params["SSN_WIDTH"]
        self.last_results = {}

    def one_build(self, name):
        if self.build.mixed:
            raise AssertionError(f"{type(self).__name__} asks for {name} of both dies, and "
                                 f"the dies of the {self.build.name} build differ")
        return self.setups[0]

    @property
    def params(self):
        return self.one_build("the parameters").params

    @property
    def model(self):
        return self.one_build("the model").model

    @model.setter
    def model(self, value):
        self.one_build("the model").model = value

    @property
    def cut_model(self):
        return self.one_build("the CUT model").cut_model

    @property
    def channels(self):
        return self.one_build("the channels").channels

    async def run_phase(self):
        self.raise_objection()
        await self.env.bring_up()
        builds = " and ".join(dict.fromkeys(setup.build.name for setup in self.setups))
        self.progress(f"{type(self).__name__} on the {builds} build, {self.width} lanes, "
                      f"{' and '.join(map(str, dict.fromkeys(self.die_channels)))} channels")
        try:
            if self.build.mixed and not self.PER_DIE:
                raise AssertionError(f"{type(self).__name__} runs on one build only")
            await self.scenario()
        except (stream.StreamTimingIncomplete, AssertionError) as error:
            self.fail(f"scenario stopped: {error}")
        self.progress(f"{type(self).__name__} finished with {len(self.failures)} failures")
        self.drop_objection()

    async def scenario(self):
        raise NotImplementedError

    # Configuration

    def die(self, index):
        return self.env.dies[index]

    def all_domains(self, die=0):
        return (1 << self.setups[die].params["NUM_DOMAINS"]) - 1

    def seeds(self, die=0):
        params = self.setups[die].params
        return [self.rng.getrandbits(params["PRPG_WIDTH"]) | 1
                for _ in range(params["NUM_SEEDS"])]

    def random_words(self, run, session, die=0):
        setup = self.setups[die]
        count = setup.model.init_eff(run, session) + setup.params["MAX_CHAIN_LEN"]
        return [[self.rng.getrandbits(setup.channels) for _ in range(count)]
                for _ in range(session.patterns + 1)]

    def topup(self, run, patterns, init=0, checkpoint=0, die=0, **fields):
        values = dict(mode=regs.MODE_TOPUP, domains=self.all_domains(die), patterns=patterns,
                      init=init, checkpoint=checkpoint, dynamic_masking=1, **FOUR_SLOTS)
        values.update(fields)
        session = Session(**values)
        session.channel_words = self.random_words(run, session, die)
        return session

    def bist(self, patterns, die=0, **fields):
        values = dict(domains=self.all_domains(die), patterns=patterns, checkpoint=2, reseed=2,
                      **FOUR_SLOTS)
        values.update(fields)
        return Session(**values)

    def rerun_sessions(self, target_patterns=4, interval=0, die=0):
        """A re-run in session 0 of an interval of a BIST session in entry 1."""
        return [Session(mode=regs.MODE_RERUN, diag_session=1, diag_interval=interval),
                self.bist(target_patterns, die)]

    def die_run(self, run, die):
        """A copy of a run for one die, with seeds of the die's own width on a bench of two
        builds."""
        if self.setups[die] is self.setups[0]:
            return replace(run)
        return replace(run, seeds=self.seeds(die))

    def with_goldens(self, run, sessions, die=0):
        """Give a run the goldens of its sessions. Each die needs a Globals of its own,
        because the goldens of one die's sessions are not those of the other's."""
        setup = self.setups[die]
        run.goldens = setup.model.goldens_for(run, sessions, setup.cut_model)
        return run

    def plan(self, die, run, sessions, config, abort=None, overrun=False, prior=None):
        """The model's outcome of a run on one die. A refused START keeps the records of the
        die's last run, and STICKY is cleared after every check."""
        if prior is None and die in self.last_results:
            prior = RunResult(records=list(self.last_results[die].records))
        setup = self.setups[die]
        result = stream.stream_run(setup.model, run, sessions, setup.cut_model, config,
                                   abort=abort, overrun=overrun, prior=prior)
        return RunPlan(die, run, sessions, config, result)

    async def program(self, die, run, sessions):
        params = self.setups[die].params
        writes = regs.global_writes(run, params)
        for index, session in enumerate(sessions[:params["NUM_SESSIONS"]]):
            writes += regs.session_writes(session, index, params)
        await self.die(die).apb.write_all(writes)

    # Stream control

    def packet_format(self, packet_cycles):
        return stream.PacketFormat(self.width, packet_cycles)

    async def disable_nodes(self):
        for die in self.env.dies:
            await die.apb.write(regs.STREAM_CTRL, 0)
        self.env.bus.stop_stream()
        await Timer(8 * PERIOD_PS, unit="ps")

    async def enable_stream(self, configs, packet_cycles):
        """Enable the nodes of both dies and sync the stream. configs holds one StreamConfig
        per die, None for a die whose node stays off. Returns the monitors of the out parts."""
        await self.enable_nodes(configs, packet_cycles)
        return await self.sync_stream(configs, packet_cycles)

    async def enable_nodes(self, configs, packet_cycles):
        """Enable the nodes with every lane low and no sync, so that they pass the bus
        through until sync_stream."""
        await self.disable_nodes()
        for index, config in enumerate(configs):
            if config is None:
                continue
            config.packet_cycles = packet_cycles
            await self.die(index).apb.write_all(regs.stream_writes(config))
        for index, config in enumerate(configs):
            if config is None or not config.node_enable:
                continue
            await self.wait_node_on(index)
        await Timer(8 * PERIOD_PS, unit="ps")

    async def wait_node_on(self, index, read=None):
        """Poll STREAM_STATUS of a die, over APB unless told otherwise, until its node is on."""
        read = read or self.die(index).apb.read
        for _ in range(ENABLE_LIMIT):
            if await read(regs.STREAM_STATUS) & regs.STREAM_NODE_ON:
                return
        raise AssertionError(f"die {index}: STREAM_STATUS never showed the node on")

    async def sync_stream(self, configs, packet_cycles):
        """Send the sync cycle to enabled nodes. Returns the monitors of the out parts."""
        packet_format = self.packet_format(packet_cycles)
        monitors = {}
        for index, config in enumerate(configs):
            if config is not None and config.transmit:
                monitors[index] = stream.OutPartMonitor(
                    packet_format, stream.Field.of(config, self.setups[index].channels))
        self.env.bus.start_stream(packet_format, list(monitors.values()))
        await Timer(4 * PERIOD_PS, unit="ps")
        for index, config in enumerate(configs):
            if config is not None and config.node_enable:
                status = await self.die(index).apb.read(regs.STREAM_STATUS)
                self.expect(status & regs.STREAM_IN_STEP,
                            f"die {index}: not in step after the sync, STREAM_STATUS {status:#x}")
        return monitors

    def schedule(self, plan, words, take_edges=None):
        """Put a run's words on the bus on the tester schedule from its START edge."""
        field = stream.Field.of(plan.config, self.setups[plan.die].channels)
        packet_format = self.env.bus.format
        write_edge = self.env.write_edge(plan.die, field, packet_format, plan.start_edge)
        first = self.env.next_packet()
        if take_edges is None:
            packets = stream.early_schedule(len(words), write_edge, first)
        else:
            packets = stream.tester_schedule(take_edges, write_edge, first, len(words))
            writes = [write_edge(packet) for packet in packets]
            margins = stream.schedule_margins(take_edges[:len(words)], writes)
            self.expect(margins.ok, f"die {plan.die}: the tester schedule breaks its own "
                        f"margins: late words {margins.late[:4]}, {margins.most_held} held")
            slack = min(take - write for take, write in zip(take_edges, writes))
            self.progress(f"die {plan.die}: words written at least {slack} cycles before "
                          f"they are taken, at most {margins.most_held} held")
        self.env.bus.builder.put_schedule(field, packets, words)
        plan.words, plan.packets = words, packets
        self.progress(f"die {plan.die}: {len(words)} words in packets {packets[:1]} to "
                      f"{packets[-1:]} from START at edge {plan.start_edge}")

    # Runs

    async def start(self, plan):
        transfer = await self.die(plan.die).apb.write(regs.CTRL, regs.START_KEY)
        self.expect(not transfer.pslverr, f"die {plan.die}: START was refused")
        plan.start_edge = transfer.complete_edge
        return plan.start_edge

    async def wait_idle(self, die_index, limit_cycles):
        die = self.die(die_index)
        deadline = die.clock.edge + limit_cycles
        while True:
            if not die.logs["cut_test_mode"].value_at(now()):
                status = await die.apb.read(regs.STATUS)
                if not status & regs.STATUS_BUSY:
                    return die.clock.edge
            if die.clock.edge > deadline:
                raise AssertionError(f"die {die_index} is still busy after {limit_cycles} cycles")
            await Timer(POLL_CYCLES * PERIOD_PS, unit="ps")

    def run_cycles(self, run, sessions, config, die=0):
        params = self.setups[die].params
        total = config_check.STREAM_ENTRY_UNIT * (params["NUM_SESSIONS"] + 1) + 400
        for session in sessions[:run.sessions]:
            load_timeline = timeline.LoadTimeline.for_session(run, session, params)
            total += (session.patterns + 2) * load_timeline.period + 64 \
                + stream.LEAD_PACKETS * config.packet_cycles
            if session.mode == regs.MODE_RERUN:
                total += 8 * (timeline.raw_unload_length(params) * max(
                    config.packet_cycles, load_timeline.div) + load_timeline.period) * 16
        return total

    async def check_results(self, plan, label):
        """STICKY, ERROR_INFO and every result record against the model."""
        apb = self.die(plan.die).apb
        result = plan.result
        sticky = await apb.read(regs.STICKY)
        self.expect(sticky == result.sticky, f"{label}: STICKY {sticky:#x}, expected "
                    f"{result.sticky:#x}")
        error_info = await apb.read(regs.ERROR_INFO)
        self.expect(error_info == result.error_info, f"{label}: ERROR_INFO {error_info:#x}, "
                    f"expected {result.error_info:#x}")
        records = []
        for session in range(self.setups[plan.die].params["NUM_SESSIONS"]):
            expected = result.records[session].words()
            for word in range(8):
                value = await apb.read(regs.result_address(session, 4 * word))
                records.append(value)
                self.expect(value == expected[word], f"{label}: session {session} record word "
                            f"{word} is {value:#x}, expected {expected[word]:#x}")
        await apb.write(regs.STICKY, regs.STICKY_MASK)
        self.last_results[plan.die] = result
        return records

    async def refused(self, label, run, sessions, config, packet_cycles, die_index=0,
                      expected_code=None, configure=True):
        """A refused START: no test entry, and irq within the check's bound. Unless told
        to configure, the die's node is left as it is, enabled and in step with config."""
        run = replace(run, irq_en=regs.STICKY_CONFIG_ERROR)
        config.packet_cycles = packet_cycles
        plan = self.plan(die_index, run, sessions, config)
        code = plan.result.error_code
        if not self.expect(code != 0, f"{label}: the model accepts the run"):
            return
        if expected_code is not None:
            self.expect(code == expected_code, f"{label}: the model gives code {code}")
        die = self.die(die_index)
        if configure:
            await self.disable_nodes()
            await die.apb.write_all(regs.stream_writes(config))
        await self.program(die_index, run, sessions)
        await self.start(plan)
        await self.wait_idle(die_index, 1024)
        requests = die.logs["rst_req"].bit_rises(0, plan.start_edge)
        entered = die.logs["cut_test_mode"].high_since(die.clock.edge_time(plan.start_edge))
        self.expect(not requests and not entered, f"{label}: the refused run entered test mode")

        # The check ends before the test entry edge, and irq follows STICKY one edge later
        rises = die.logs["irq"].bit_rises(0, plan.start_edge)
        check_cycles = config_check.stream_check_cycles(self.setups[die_index].params)
        limit = plan.start_edge + check_cycles + 2
        self.expect(rises and rises[0] <= limit, f"{label}: irq rose at {rises[:1]}, START at "
                    f"{plan.start_edge}, limit {limit}")
        self.progress(f"{label}: code {code} in session {plan.result.error_session}, irq after "
                      f"{rises[0] - plan.start_edge if rises else '-'} cycles")
        await self.check_results(plan, label)
        await die.apb.write(regs.IRQ_EN, 0)
        return plan

    async def check_neighbour(self, plan, label):
        """A finished top-up run on the other die, with every word taken and none sent."""
        other_label = f"{label}, die {plan.die}"
        self.check_pulses(plan, other_label)
        self.check_run_edges(plan, other_label)
        self.check_quiet_channels(plan, other_label)
        await self.check_results(plan, other_label)
        await self.check_stream_status(plan, other_label, rx=len(plan.words), tx=0)

    async def check_stream_status(self, plan, label, rx=None, tx=None, overrun=0):
        apb = self.die(plan.die).apb
        status = await apb.read(regs.STREAM_STATUS)
        expected = regs.STREAM_IN_STEP | regs.STREAM_NODE_ON | (regs.STREAM_OVERRUN if overrun else 0)
        self.expect(status == expected, f"{label}: STREAM_STATUS {status:#x}, expected {expected:#x}")
        if rx is not None:
            count = await apb.read(regs.STREAM_RX_COUNT)
            self.expect(count == rx, f"{label}: STREAM_RX_COUNT {count}, expected {rx}")
        if tx is not None:
            count = await apb.read(regs.STREAM_TX_COUNT)
            self.expect(count == tx, f"{label}: STREAM_TX_COUNT {count}, expected {tx}")

    def check_quiet_channels(self, plan, label, since=None):
        """chan_out and chan_strobe stay low in stream mode, and in mission mode from since."""
        die = self.die(plan.die)
        if since is None:
            since = die.clock.edge_time(plan.start_edge)
        for name in ("chan_out", "chan_strobe"):
            high = die.logs[name].high_since(since)
            self.expect(not high, f"{label}: {name} went high at {high[:3]} ps")

    def test_pulses(self, die, domain, after_edge):
        """cut_clk pulses of one domain while cut_test_mode is high, because the gates are open
        and every domain follows clk outside test mode."""
        mode = die.logs["cut_test_mode"]
        rises = mode.bit_rises(0, after_edge)
        if not rises:
            return []
        since = die.clock.edge_time(rises[0])
        falls = [die.clock.cycle_at(t) for t, value in mode.changes if t > since and not value]
        end = falls[0] if falls else None
        return [edge for edge in die.logs["cut_clk"].bit_rises(domain, rises[0] + 1)
                if end is None or edge < end]

    def check_pulses(self, plan, label, session_index=0, last_load=None, last_window=False,
                     shift_pulses=None):
        """Every cut_clk pulse of every domain against the pin-mode timeline of the session,
        counted from its first pulse. shift_pulses gives the pulses of a load cut short by a
        wait instead."""
        die = self.die(plan.die)
        params = self.setups[plan.die].params
        session = plan.sessions[session_index]
        load_timeline = timeline.LoadTimeline.for_session(plan.run, session, params)
        origin = None
        for domain in range(params["NUM_DOMAINS"]):
            observed = self.test_pulses(die, domain, plan.start_edge)
            if shift_pulses is not None:
                expected = [load_timeline.shift_pulse(t) for t in range(shift_pulses)]
            else:
                expected = timeline.session_clock_edges(load_timeline, session.patterns, domain,
                                                        last_load, last_window)
            if not observed or not expected:
                self.expect(len(observed) == len(expected), f"{label}: domain {domain} pulsed "
                            f"{len(observed)} times, expected {len(expected)}")
                continue
            origin = observed[0] if origin is None else origin
            relative = [edge - origin for edge in observed]
            if relative != expected:
                first = next((i for i, (a, b) in enumerate(zip(relative, expected)) if a != b),
                             min(len(relative), len(expected)))
                self.fail(f"{label}: domain {domain} has {len(relative)} pulses, expected "
                          f"{len(expected)}; first difference at pulse {first}: "
                          f"{relative[first:first + 3]} against {expected[first:first + 3]}")
        return origin

    def check_run_edges(self, plan, label):
        """The first shift pulse and the exit request at the edges of the stream run timing."""
        die = self.die(plan.die)
        run_timeline = stream.StreamRunTimeline(plan.run, plan.sessions,
                                                self.setups[plan.die].params, plan.config)
        pulses = self.test_pulses(die, 0, plan.start_edge)
        first = plan.start_edge + run_timeline.first_pulses()[0]
        self.expect(pulses[:1] == [first], f"{label}: first shift pulse at edge {pulses[:1]}, "
                    f"the stream run timing gives {first} (START at {plan.start_edge})")
        requests = die.logs["rst_req"].bit_rises(0, plan.start_edge)
        request = plan.start_edge + run_timeline.stop() + 1
        self.expect(requests[:1] == [request], f"{label}: rst_req rose at edge {requests[:1]}, "
                    f"the stream run timing gives {request}")

    def held_schedule(self, plan, words, pauses):
        """Put a run's words on the tester schedule with some held back. pauses maps a word
        to the cycles after its take edge before which the tester does not send it. The
        words after it follow on the schedule, with their take edges moved by as much.
        Returns (word, take edge, write edge) of each held word, in order."""
        take = self.take_edges(plan)
        field = stream.Field.of(plan.config, self.setups[plan.die].channels)
        write_edge = self.env.write_edge(plan.die, field, self.env.bus.format, plan.start_edge)
        first = self.env.next_packet()
        held, moved, late = {}, [], 0
        for word, edge in enumerate(take[:len(words)]):
            if word in pauses:
                late = max(late, pauses[word] + 4)
                packet = first
                while write_edge(packet) < edge + pauses[word]:
                    packet += 1
                held[word] = packet
            moved.append(edge + late)
        packets = stream.tester_schedule(moved, write_edge, first, len(words), held=held)
        self.env.bus.builder.put_schedule(field, packets, words)
        plan.words, plan.packets = words, packets
        return [(word, take[word], write_edge(packets[word])) for word in sorted(pauses)]

    def check_moved_pulses(self, plan, label, held):
        """Every pulse of every domain at its stream run edge, moved by the waits for the
        held words, which held_schedule gives. A word of a load's INIT steps or slice 0
        moves the load from shift pulse 0 on and a word of slice t from pulse t, so the
        capture pulses of the window before stay in place. Words that move the same pulse
        wait together, and the pulse waits for the latest of them. Returns the sum of the
        moves, None if a pulse is missing."""
        die = self.die(plan.die)
        session = plan.sessions[0]
        load_timeline = timeline.LoadTimeline.for_session(plan.run, session, self.params)
        per_load = len(load_timeline.channel_edges())
        first_pulse = plan.start_edge + stream.StreamRunTimeline(
            plan.run, plan.sessions, self.params, plan.config).first_pulses()[0]
        expected = [timeline.session_clock_edges(load_timeline, session.patterns, domain)
                    for domain in range(self.params["NUM_DOMAINS"])]
        observed = [self.test_pulses(die, domain, plan.start_edge)
                    for domain in range(self.params["NUM_DOMAINS"])]

        # Group the held words by the first pulse that they move
        groups = {}
        for word, take_edge, written in held:
            load, index = divmod(word, per_load)
            moved_from = load * load_timeline.period + load_timeline.shift_pulse(
                max(0, index - load_timeline.init))
            groups.setdefault(moved_from, []).append((word, take_edge, written))

        # Measure each move at the first pulse that it moves, on top of the moves before it
        moves, delay = [], 0
        for moved_from, words in sorted(groups.items()):
            index = sum(1 for edge in expected[0] if edge < moved_from)
            if not self.expect(len(observed[0]) > index, f"{label}: {len(observed[0])} pulses"):
                return None
            step = observed[0][index] - (first_pulse + expected[0][index] + delay)
            bound = max(written - (take_edge + delay) for _, take_edge, written in words)
            names = [word for word, _, _ in words]
            self.expect(bound - 1 <= step <= bound + 5, f"{label}: pulse {index} moved {step} "
                        f"cycles for words {names} written up to {bound} cycles after their "
                        f"take edges")
            self.progress(f"{label}: pulse {index} moved {step} cycles for words {names} "
                          f"written up to {bound} late")
            delay += step
            moves.append((moved_from, delay))

        # Compare every pulse
        def moved(edge):
            return next((total for start, total in reversed(moves) if edge >= start), 0)

        for domain, (edges, seen) in enumerate(zip(expected, observed)):
            edges = [first_pulse + edge + moved(edge) for edge in edges]
            if edges != seen:
                wrong = next((i for i, (a, b) in enumerate(zip(seen, edges)) if a != b),
                             min(len(seen), len(edges)))
                self.fail(f"{label}: domain {domain} has {len(seen)} pulses, expected "
                          f"{len(edges)}; first difference at pulse {wrong}: "
                          f"{seen[wrong:wrong + 3]} against {edges[wrong:wrong + 3]}")
        return delay

    def check_raw(self, plan, monitor, label, complete=True):
        """Every raw word against the model, in order."""
        expected = []
        for outcome in plan.result.sessions:
            if outcome.trace is not None and hasattr(outcome.trace, "raw_streams"):
                expected += stream.raw_words(outcome.trace, self.setups[plan.die].channels)
        observed = monitor.words
        self.expect(not monitor.errors, f"{label}: {monitor.errors[:2]}")
        wrong = [index for index, (a, b) in enumerate(zip(observed, expected)) if a != b]
        self.expect(not wrong, f"{label}: raw word {wrong[:1]} of {len(observed)} is "
                    f"{[hex(observed[i]) for i in wrong[:3]]}, expected "
                    f"{[hex(expected[i]) for i in wrong[:3]]}")
        if complete:
            self.expect(len(observed) == len(expected), f"{label}: {len(observed)} raw words "
                        f"received, expected {len(expected)}")
        self.progress(f"{label}: {min(len(observed), len(expected))} raw words compared")
        return expected

    async def run_plans(self, plans, label, take_edges=None, early=False):
        """Program and start every plan, put its words on the schedule, wait for the end."""
        for plan in plans:
            await self.program(plan.die, plan.run, plan.sessions)

        async def one(plan):
            await self.start(plan)
            words = stream.topup_words(self.setups[plan.die].model, plan.run, plan.sessions)
            if words:
                edges = None if early else take_edges[plan.die]
                self.schedule(plan, words, edges)
            await self.wait_idle(plan.die, self.run_cycles(plan.run, plan.sessions, plan.config,
                                                           plan.die))

        await Combine(*[cocotb.start_soon(one(plan)) for plan in plans])
        self.progress(f"{label}: {len(plans)} runs ended")

    def init_split(self, run, session, load=0):
        """Words up to an INIT word of the window after a load whose edge falls on a capture
        slot."""
        load_timeline = timeline.LoadTimeline.for_session(run, session, self.params)
        slots = [load_timeline.capture_slot(k) for k in range(load_timeline.nslot)]
        init_edges = load_timeline.topup_init_edges()
        inside = [i for i, edge in enumerate(init_edges) if slots[0] <= edge < slots[-1]]
        if not inside:
            raise AssertionError(f"no INIT step of a window falls on a capture slot: INIT at "
                                 f"{init_edges}, slots at {slots}")
        per_load = len(load_timeline.channel_edges())
        return per_load * (load + 1) + inside[0], load_timeline

    def take_edges(self, plan):
        return stream.StreamRunTimeline(plan.run, plan.sessions, self.setups[plan.die].params,
                                        plan.config).take_edges()

    async def wait_change(self, die, name, after_edge, rising=True, bit=0, limit=20000):
        """Edge at which one bit of a logged signal first rose (or fell) after an edge."""
        log = die.logs[name]
        deadline = die.clock.edge + limit
        since = die.clock.edge_time(after_edge)
        while die.clock.edge < deadline:
            previous = log.value_at(since - 1)
            for time_ps, value in log.changes:
                if time_ps < since:
                    continue
                old, new = (previous >> bit) & 1, (value >> bit) & 1
                previous = value
                if old != new and new == int(rising):
                    return die.clock.cycle_at(time_ps)
            await Timer(PERIOD_PS, unit="ps")
        raise AssertionError(f"{name}[{bit}] did not {'rise' if rising else 'fall'} within "
                             f"{limit} cycles")

    async def clear_sticky(self, die_index):
        await self.die(die_index).apb.write(regs.STICKY, regs.STICKY_MASK)


# Top-up


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamTopUpTest(StreamTest):
    """Long top-up sessions on both dies at once, at every DIV that the bandwidth rule
    accepts, signed against the model with no overrun or stall, and run again in pin mode
    with the same signatures and pulses. Then START refused on each die at every DIV with
    the shortest packet that the rule refuses. With +bdf_topup_edge=1 both dies then run at
    the longest packets that the rule accepts at each DIV, at the largest INIT and at any.
    +bdf_topup_long sets the patterns of the long session."""

    PER_DIE = True
    LONG_PATTERNS = 240
    PATTERNS = 32
    EDGE_PATTERNS = 64

    async def scenario(self):
        divs = self.accepted_divs()
        self.progress(f"DIV {[regs.DIV_VALUES[d] for d in divs]} accepted at the default INIT")
        if not self.expect(divs, "the bandwidth rule accepts no DIV for two dies on this build"):
            return

        # The long session at the fastest DIV, where the bus has the least to spare
        long_patterns = int(cocotb.plusargs.get("bdf_topup_long", self.LONG_PATTERNS))
        for div_sel in divs:
            patterns = long_patterns if div_sel == divs[0] else self.PATTERNS
            await self.both_dies(div_sel, patterns)
        await self.bandwidth_refusals()
        if cocotb.plusargs.get("bdf_topup_edge") == "1":
            await self.accept_edges(divs)

    def layout_passes(self, div_sel, packet_cycles=None, init=0, dies=(0, 1)):
        """The dies' top-up sessions pass the bandwidth rule at a DIV select, at the packet
        of the top-up layout or a longer one."""
        configs, layout_cycles = topup_layout(self.die_channels, self.width)
        run = Globals(sessions=1, div_sel=div_sel, timeout=1)
        for die in dies:
            params = self.setups[die].params
            session = Session(mode=regs.MODE_TOPUP, domains=self.all_domains(die), patterns=1,
                              init=init, **FOUR_SLOTS)
            config = replace(configs[die], packet_cycles=packet_cycles or layout_cycles)
            if not (config_check.bandwidth_ok(run, session, config, params)
                    and config_check.field_fits(config, params)):
                return False
        return True

    def accepted_divs(self):
        """DIV selects at which both dies' top-up sessions pass the bandwidth rule."""
        return [div_sel for div_sel in (0, 1, 2) if self.layout_passes(div_sel)]

    async def bandwidth_refusals(self):
        """START of the top-up layout refused with code 24 on each die, at every DIV with
        the fewest PACKET_CYCLES that the bandwidth rule refuses for the die."""
        configs, layout_cycles = topup_layout(self.die_channels, self.width)
        for div_sel in (0, 1, 2):
            div = regs.DIV_VALUES[div_sel]
            refused = [[cycles for cycles in range(layout_cycles, div + 2)
                        if not self.layout_passes(div_sel, cycles, dies=(die,))]
                       for die in range(2)]
            if not any(refused):
                self.progress(f"DIV {div}: the bandwidth rule refuses no packet up to "
                              f"{div + 1} cycles")
                continue
            run = Globals(sessions=1, seeds=self.seeds(), div_sel=div_sel, timeout=0xFFFF)
            for die, config in enumerate(configs):
                if not refused[die]:
                    self.progress(f"DIV {div}: the bandwidth rule refuses no packet up to "
                                  f"{div + 1} cycles on die {die}")
                    continue
                packet_cycles = refused[die][0]
                term = "PACKET_CYCLES above DIV" if packet_cycles > div else "pattern period"
                die_run = self.die_run(run, die)
                sessions = [self.topup(die_run, 2, die=die)]
                label = f"top-up refused at DIV {div}, {packet_cycles}-cycle packets ({term}), " \
                    f"die {die}"
                await self.refused(label, die_run, sessions, replace(config), packet_cycles,
                                   die_index=die, expected_code=config_check.STREAM_BANDWIDTH)

    def accept_edges_at(self, div_sel):
        """Pairs of INIT and PACKET_CYCLES at the bandwidth rule's accept edge for the top-up
        layout at a DIV select: the longest packet at the largest INIT that the rule accepts,
        and the longest packet at any INIT, with the largest INIT that it allows there."""
        _, layout_cycles = topup_layout(self.die_channels, self.width)
        div = regs.DIV_VALUES[div_sel]
        accepted = [(cycles, init) for init in range(1, config_check.MAX_INIT + 1)
                    for cycles in range(layout_cycles, div + 1)
                    if self.layout_passes(div_sel, cycles, init)]
        if not accepted:
            return []
        largest_init = max(init for _, init in accepted)
        at_largest = max(cycles for cycles, init in accepted if init == largest_init)
        longest = max(cycles for cycles, _ in accepted)
        init_at_longest = max(init for cycles, init in accepted if cycles == longest)
        return sorted({(largest_init, at_largest), (init_at_longest, longest)})

    async def accept_edges(self, divs):
        """Both dies at the longest packets that the rule accepts at each DIV, where the
        receive FIFO runs closest to empty. An edge at the packet already run is left out."""
        _, layout_cycles = topup_layout(self.die_channels, self.width)
        start = time.process_time()
        for div_sel in divs:
            div = regs.DIV_VALUES[div_sel]
            edges = self.accept_edges_at(div_sel)
            if not self.expect(edges, f"DIV {div}: the bandwidth rule accepts no packet with "
                               "any INIT"):
                continue
            for init, packet_cycles in edges:
                edge = f"DIV {div}: accepted at INIT {init} with {packet_cycles}-cycle packets"
                if packet_cycles == layout_cycles:
                    self.progress(f"{edge}, already run")
                    continue
                self.progress(edge)
                await self.both_dies(div_sel, self.EDGE_PATTERNS, packet_cycles, init)
        self.progress(f"accept edges took {time.process_time() - start:.0f} s of CPU")

    async def both_dies(self, div_sel, patterns, packet_cycles=None, init=0):
        """Top-up sessions on both dies in the top-up layout, at its own packet or a longer
        one, then again in pin mode."""
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=div_sel, timeout=0xFFFF)
        configs, layout_cycles = topup_layout(self.die_channels, self.width)
        packet_cycles = packet_cycles or layout_cycles
        configs = [replace(config, packet_cycles=packet_cycles) for config in configs]
        label = f"top-up of {patterns} patterns at DIV {run.div}"
        if packet_cycles != layout_cycles or init:
            label += f", {packet_cycles}-cycle packets, INIT {init}"
        plans = []
        for die in range(2):
            die_run = self.die_run(run, die)
            sessions = [self.topup(die_run, patterns, init=init,
                                   checkpoint=patterns // 4 or 1, die=die)]
            self.with_goldens(die_run, sessions, die)
            plans.append(self.plan(die, die_run, sessions, configs[die]))
        edges = {plan.die: self.take_edges(plan) for plan in plans}
        await self.enable_stream(configs, packet_cycles)
        await self.run_plans(plans, label, take_edges=edges)
        streamed = await self.check_topup(plans, label)
        await self.pin_mode(plans, label, streamed)

    async def check_topup(self, plans, label):
        """Model checks of every die's stream run. Returns each die's record words and pulses."""
        observed = {}
        for plan in plans:
            die_label = f"{label}, die {plan.die}"
            self.expect(plan.result.error_code == 0, f"{die_label}: the model refuses the run "
                        f"with code {plan.result.error_code}")
            pulses = self.relative_pulses(plan)
            self.check_pulses(plan, die_label)
            self.check_run_edges(plan, die_label)
            self.check_quiet_channels(plan, die_label)
            records = await self.check_results(plan, die_label)
            await self.check_stream_status(plan, die_label, rx=len(plan.words), tx=0)
            observed[plan.die] = (records, pulses)
        self.progress(f"{label}: signatures, pulses, run edges and word counts checked")
        return observed

    def relative_pulses(self, plan):
        """cut_clk pulses of every domain in test mode, counted from the first."""
        die = self.die(plan.die)
        pulses = [self.test_pulses(die, domain, plan.start_edge)
                  for domain in range(self.setups[plan.die].params["NUM_DOMAINS"])]
        origin = min((edges[0] for edges in pulses if edges), default=0)
        return [[edge - origin for edge in edges] for edges in pulses]

    async def pin_mode(self, plans, label, streamed):
        """The same sessions on both dies in pin mode, with the words on chan_in."""
        label = f"{label} in pin mode"
        await self.disable_nodes()
        pin_plans = []
        for plan in plans:
            config = StreamConfig(source=0)
            await self.die(plan.die).apb.write_all(regs.stream_writes(config))
            pin_plans.append(self.plan(plan.die, plan.run, plan.sessions, config))

        async def one(plan):
            die = self.die(plan.die)
            await self.program(plan.die, plan.run, plan.sessions)
            die.feed(stream.topup_words(self.setups[plan.die].model, plan.run, plan.sessions))
            await self.start(plan)
            await self.wait_idle(plan.die, self.run_cycles(plan.run, plan.sessions, plan.config,
                                                           plan.die))
            die.stop_feed()

        await Combine(*[cocotb.start_soon(one(plan)) for plan in pin_plans])
        for plan in pin_plans:
            die, die_label = self.die(plan.die), f"{label}, die {plan.die}"
            self.expect(len(die.taken) == len(die.words) and not die.extra,
                        f"{die_label}: {len(die.taken)} of {len(die.words)} words taken, "
                        f"{die.extra} strobes past the last")
            pulses = self.relative_pulses(plan)
            self.check_pulses(plan, die_label)
            records = await self.check_results(plan, die_label)
            stream_records, stream_pulses = streamed[plan.die]
            self.expect(records == stream_records, f"{die_label}: result records differ from "
                        f"the stream run's")
            same = [domain for domain, (a, b) in enumerate(zip(pulses, stream_pulses)) if a == b]
            domains = self.setups[plan.die].params["NUM_DOMAINS"]
            self.expect(len(same) == domains, f"{die_label}: only domains "
                        f"{same} pulse at the stream run's edges")
        self.progress(f"{label}: records and pulses equal to the stream run's")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamRefusedBesideTest(StreamTopUpTest):
    """START refused by the bandwidth rule on the die with the most channels, on the packet
    of the top-up layout, while the other die runs a top-up session on the same packets.
    The refused die's node stays in step with nothing taken, and the other die's run ends as
    the model gives it."""

    PATTERNS = 24

    async def scenario(self):
        configs, packet_cycles = topup_layout(self.die_channels, self.width)
        refused_die = max((0, 1), key=lambda die: self.die_channels[die])
        other_die = 1 - refused_die
        refused_divs = [div_sel for div_sel in (0, 1, 2)
                        if not self.layout_passes(div_sel, dies=(refused_die,))]
        running_divs = [div_sel for div_sel in (0, 1, 2)
                        if self.layout_passes(div_sel, dies=(other_die,))]
        if not self.expect(refused_divs and running_divs, f"{packet_cycles}-cycle packets: "
                           f"the rule refuses die {refused_die} at DIV select {refused_divs} "
                           f"and accepts die {other_die} at {running_divs}"):
            return

        # Plan the other die's run and the refused one
        run = Globals(sessions=1, seeds=self.seeds(other_die), div_sel=running_divs[0],
                      timeout=0xFFFF)
        sessions = [self.topup(run, self.PATTERNS, checkpoint=self.PATTERNS // 4, die=other_die)]
        self.with_goldens(run, sessions, other_die)
        other = self.plan(other_die, run, sessions, configs[other_die])
        refused_run = Globals(sessions=1, seeds=self.seeds(refused_die),
                              div_sel=refused_divs[0], timeout=0xFFFF)
        refused_sessions = [self.topup(refused_run, 2, die=refused_die)]
        label = f"START at DIV {refused_run.div} refused on die {refused_die} beside a top-up " \
            f"at DIV {run.div} on die {other_die}, {packet_cycles}-cycle packets"

        # Refuse START on one die once the other shifts its first load
        await self.enable_stream(configs, packet_cycles)
        running = cocotb.start_soon(self.run_plans([other], label,
                                                   take_edges={other_die: self.take_edges(other)}))
        length = self.setups[other_die].params["MAX_CHAIN_LEN"]
        while other.start_edge is None \
                or len(self.test_pulses(self.die(other_die), 0, other.start_edge)) < length:
            await Timer(16 * PERIOD_PS, unit="ps")
        refused = await self.refused(label, refused_run, refused_sessions,
                                     replace(configs[refused_die]), packet_cycles,
                                     die_index=refused_die,
                                     expected_code=config_check.STREAM_BANDWIDTH,
                                     configure=False)
        self.expect(self.die(other_die).logs["cut_test_mode"].value_at(now()),
                    f"{label}: die {other_die} left test mode before the refusal was checked")
        await running

        # The refused die took nothing, and the other ran as if alone
        if refused is not None:
            await self.check_stream_status(refused, f"{label}, die {refused_die}", rx=0, tx=0)
        await self.check_neighbour(other, label)
        self.progress(f"{label}: refused with nothing taken, {self.PATTERNS} patterns beside it "
                      "as the model gives them")


# Diagnostic re-run


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamRerunTest(StreamTest):
    """Raw unload of a re-run on die 0, alone and then beside a top-up session on die 1.
    With +bdf_rerun_layout=spanning the parts beside each other cross a bus cycle boundary,
    first inside die 1's in part and then inside die 0's out part."""

    PER_DIE = True

    async def scenario(self):
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=1, timeout=0xFFFF)
        sessions = self.rerun_sessions()

        # Re-run alone, die 1 passing the bus through with its node off
        packet_cycles = -(-(self.die_channels[0] + 1) // self.width)
        plan = self.plan(0, run, sessions, transmit_only(packet_cycles=packet_cycles))
        monitors = await self.enable_stream([plan.config, None], packet_cycles)
        await self.run_plans([plan], "re-run alone", early=True)
        await Timer(64 * PERIOD_PS, unit="ps")
        expected = self.check_raw(plan, monitors[0], "re-run alone")
        self.check_run_edges(plan, "re-run alone")
        await self.check_results(plan, "re-run alone")
        await self.check_stream_status(plan, "re-run alone", rx=0, tx=len(expected))
        self.check_quiet_channels(plan, "re-run alone")

        for configs, packet_cycles in self.beside_layouts():
            await self.beside_topup(run, sessions, configs, packet_cycles)

    def beside_layouts(self):
        layout = cocotb.plusargs.get("bdf_rerun_layout", "shared")
        if layout == "spanning":
            if self.width < self.channels + 1 + (self.channels + 1) // 2:
                raise AssertionError(f"{self.width} lanes leave no room for the spanning layouts")
            return spanning_layouts(self.channels, self.width)
        if layout != "shared":
            raise AssertionError(f"unknown +bdf_rerun_layout={layout}")
        return [mixed_layout(self.die_channels, self.width)]

    async def beside_topup(self, run, sessions, configs, packet_cycles):
        """Re-run on die 0 beside top-up on die 1."""
        label = f"re-run at bit {configs[0].offset} beside top-up at bit {configs[1].offset} " \
            f"of {packet_cycles}-cycle packets"
        rerun = self.plan(0, run, sessions, configs[0])
        topup_run = Globals(sessions=1, seeds=self.seeds(1), div_sel=1, timeout=0xFFFF)
        topup_sessions = [self.topup(topup_run, 16, checkpoint=4, die=1)]
        self.with_goldens(topup_run, topup_sessions, 1)
        topup = self.plan(1, topup_run, topup_sessions, configs[1])
        edges = {1: self.take_edges(topup)}
        monitors = await self.enable_stream(configs, packet_cycles)
        await self.run_plans([rerun, topup], label, take_edges=edges)
        await Timer(64 * PERIOD_PS, unit="ps")
        expected = self.check_raw(rerun, monitors[0], label)
        await self.check_results(rerun, f"{label}, die 0")
        await self.check_stream_status(rerun, f"{label}, die 0", tx=len(expected))
        self.check_run_edges(rerun, f"{label}, die 0")
        self.check_pulses(topup, f"{label}, die 1")
        self.check_run_edges(topup, f"{label}, die 1")
        await self.check_results(topup, f"{label}, die 1")
        await self.check_stream_status(topup, f"{label}, die 1", rx=len(topup.words))


# Aborts


class AbortScenarios(StreamTest):
    """Runs that wait for a withheld word or a free transmit entry, and aborts in them."""

    WITHHELD_SLICE = 5
    STALE_HELD = 8

    def window_edges(self, run, session, load):
        """(W0, Q) of the window after a load of session 0, counted from S, with Q the edge at
        which its SE_POST cycles end."""
        load_timeline = timeline.LoadTimeline.for_session(run, session, self.params)
        first = stream.StreamRunTimeline(run, [session], self.params,
                                         receive_only()).first_pulses()[0]
        w0 = first + load * load_timeline.period + load_timeline.w0
        return w0, w0 + load_timeline.se_pre + load_timeline.nslot + load_timeline.se_post

    def timeout_window(self, run):
        """(INIT, load) of a top-up session whose timeout at S + 1024 falls in a window
        after W0 and before its edge Q - 1, so that the abort waits for the window's end."""
        expiry = 1024 * run.timeout
        for init in range(3, config_check.STREAM_MAX_INIT + 1):
            probe = Session(mode=regs.MODE_TOPUP, domains=self.all_domains(), patterns=1,
                            init=init, **FOUR_SLOTS)
            for load in range(expiry):
                w0, q = self.window_edges(run, probe, load)
                if w0 > expiry:
                    break
                if w0 <= expiry <= q - 1:
                    return init, load
        raise AssertionError(f"no INIT puts a window over edge S + {expiry}")

    async def init_wait(self, source, label=None):
        label = label or f"{source} in an INIT wait"
        timeout = 1 if source == "timeout" else 0xFFFF
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=timeout)
        init, load = self.timeout_window(run) if source == "timeout" else (0, 0)
        sessions = [self.topup(run, load + 2, init=init, checkpoint=1)]
        self.with_goldens(run, sessions)
        sent, load_timeline = self.init_split(run, sessions[0], load)
        w0, q = self.window_edges(run, sessions[0], load)
        plan = self.plan(0, run, sessions, receive_only(), abort=(0, load, source))
        await self.enable_stream([plan.config, None], 1)
        await self.program(0, run, sessions)
        await self.start(plan)
        words = stream.topup_words(self.model, run, sessions)
        self.schedule(plan, words[:sent], self.take_edges(plan)[:sent])
        w0 += plan.start_edge
        q += plan.start_edge

        # Complete ABORT in the window's first cycle, after its decision point, while the
        # INIT word after the last one sent waits
        die = self.die(0)
        transfer = None
        if source == "key":
            while die.clock.edge < w0 - 2:
                await Timer(PERIOD_PS, unit="ps")
            transfer = await die.apb.write(regs.CTRL, regs.ABORT_KEY)
            self.progress(f"{label}: ABORT accepted at edge {transfer.complete_edge}, W0 at {w0}")
        await self.wait_idle(0, self.run_cycles(run, sessions, plan.config))

        # The abort becomes pending inside the window after load `load`
        pending = self.pending_edges(plan, source, transfer)
        self.expect(w0 - 1 <= pending[0] and pending[1] <= q - 1, f"{label}: the abort is "
                    f"pending from {pending[0]} to {pending[1]}, not inside the window from "
                    f"{w0} to {q - 1}")
        se_falls = [die.clock.cycle_at(t) for t, v in die.logs["cut_se"].changes
                    if t >= die.clock.edge_time(plan.start_edge) and not v & 1]
        self.expect(se_falls[load:load + 1] == [w0], f"{label}: window {load} begins at "
                    f"{se_falls[load:load + 1]}, the stream run timing gives {w0}")
        self.check_pulses(plan, label, last_load=load, last_window=True)
        self.check_exit(plan, label, pending, q)
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=sent)
        return plan, sent

    def check_exit(self, plan, label, pending, window_done=None):
        """rst_req at the edge after the stop that the specification gives for an abort
        pending from edge A in pending[0] to pending[1]: A + 3 in a load, raw-unload or late
        INIT wait, and Q + 2 in an INIT wait of a window whose SE_POST ends at Q."""
        die = self.die(plan.die)
        requests = die.logs["rst_req"].bit_rises(0, plan.start_edge)
        expected = set()
        for pending_edge in range(pending[0], pending[1] + 1):
            if window_done is not None and pending_edge <= window_done - 1:
                expected.add(window_done + 2 + 1)
            else:
                expected.add(pending_edge + 3 + 1)
        self.expect(requests[:1] and requests[0] in expected, f"{label}: rst_req rose at edge "
                    f"{requests[:1]}, expected {sorted(expected)} (abort pending from "
                    f"{pending[0]} to {pending[1]}, window done at {window_done})")
        self.progress(f"{label}: abort pending from {pending[0]}, window done at {window_done}, "
                      f"rst_req at {requests[:1]}")

    def pending_edges(self, plan, source, transfer=None):
        """Edges at which an abort becomes pending: exactly S + 1024 * TIMEOUT for the
        timeout, and at most 2 edges after the one that accepts an ABORT key."""
        if source == "timeout":
            expiry = plan.start_edge + 1024 * plan.run.timeout
            return expiry, expiry
        return transfer.complete_edge, transfer.complete_edge + 2

    async def load_wait(self, source):
        label = f"{source} in a load wait"
        timeout = 1 if source == "timeout" else 0xFFFF
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=timeout)
        sessions = [self.topup(run, 3, checkpoint=1)]
        self.with_goldens(run, sessions)
        init = self.model.init_eff(run, sessions[0])
        sent = init + self.WITHHELD_SLICE
        plan = self.plan(0, run, sessions, receive_only(), abort=(0, -1, source))
        await self.enable_stream([plan.config, None], 1)
        await self.program(0, run, sessions)
        await self.start(plan)
        self.schedule(plan, stream.topup_words(self.model, run, sessions)[:sent])
        die = self.die(0)
        if source == "key":
            pulses = 0
            while pulses < self.WITHHELD_SLICE:
                await Timer(16 * PERIOD_PS, unit="ps")
                pulses = len(self.test_pulses(die, 0, plan.start_edge))
            await Timer(32 * PERIOD_PS, unit="ps")
            transfer = await die.apb.write(regs.CTRL, regs.ABORT_KEY)
        else:
            transfer = None
        await self.wait_idle(0, 4096)
        self.check_pulses(plan, label, shift_pulses=self.WITHHELD_SLICE)
        self.check_exit(plan, label, self.pending_edges(plan, source, transfer))
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=sent)

    async def raw_wait(self, source):
        """A re-run with PACKET_CYCLES above DIV waits on the transmit FIFO."""
        label = f"{source} in a raw-unload wait"
        timeout = 1 if source == "timeout" else 0xFFFF
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=timeout)
        sessions = self.rerun_sessions()
        packet_cycles = 16
        config = transmit_only(packet_cycles=packet_cycles)
        unload = timeline.raw_unload_length(self.params)
        die = self.die(0)
        monitors = await self.enable_stream([config, None], packet_cycles)
        await self.program(0, run, sessions)
        plan = self.plan(0, run, sessions, config)
        await self.start(plan)
        seen = None
        if source == "key":
            while len(monitors[0].words) < 12:
                await Timer(32 * PERIOD_PS, unit="ps")
            await die.apb.write(regs.CTRL, regs.ABORT_KEY)
            seen = len(monitors[0].words)
        await self.wait_idle(0, 8192)
        await Timer(TX_DRAIN_PACKETS * packet_cycles * PERIOD_PS, unit="ps")

        # Every word on the bus is the next raw word of the whole re-run
        pushed = await die.apb.read(regs.STREAM_TX_COUNT)
        expected = self.check_raw(plan, monitors[0], label, complete=False)
        self.expect(len(monitors[0].words) == pushed, f"{label}: {len(monitors[0].words)} raw "
                    f"words on the bus, {pushed} put into the transmit FIFO")
        if seen is not None:
            self.expect(pushed <= seen + stream.TX_DEPTH + 2, f"{label}: {pushed} words put "
                        f"after ABORT, {seen} were on the bus when it was accepted")
        self.expect(pushed % unload != 0, f"{label}: {pushed} words, a whole number of raw "
                    "unloads, so the abort did not stop one")

        # The interrupted pattern is neither complete nor counted
        plan.result = stream.stream_run(self.model, run, sessions, self.cut_model, config,
                                        abort=(0, pushed // unload - 1, source))
        await self.check_results(plan, label)
        return plan, expected[pushed - 1] if 0 < pushed <= len(expected) else None

    async def retry(self):
        """A run aborted in an INIT wait, and the run again with stale words of the aborted
        run in the receive FIFO and on the bus at START."""
        label = "retry after an abort"
        plan, sent = await self.init_wait("key", f"{label}, aborted run")
        run, sessions = plan.run, plan.sessions
        words = stream.topup_words(self.model, run, sessions)
        field = stream.Field.of(plan.config, self.channels)
        builder = self.env.bus.builder
        retry = self.plan(0, run, sessions, plan.config)
        await self.program(0, run, sessions)

        # Put stale words into the receive FIFO
        stale = words[sent:sent + self.STALE_HELD]
        first = self.env.next_packet()
        builder.put_schedule(field, range(first, first + len(stale)), stale)
        await Timer((len(stale) + 16) * PERIOD_PS, unit="ps")

        # Keep stale words on the bus in every packet until START is accepted
        started = cocotb.start_soon(self.start(retry))
        in_flight = 0
        while not started.done():
            packet = self.env.next_packet(lead_cycles=1)
            if packet not in builder.packets:
                builder.put(packet, field, words[(sent + in_flight) % len(words)])
                in_flight += 1
            await Timer(PERIOD_PS, unit="ps")
        await started
        last_sent = max(builder.packets)
        self.progress(f"{label}: {len(stale)} stale words held and {in_flight} on the bus up to "
                      f"packet {last_sent}, START at edge {retry.start_edge}")

        self.schedule(retry, words, self.take_edges(retry))
        self.expect(retry.packets[0] > last_sent, f"{label}: the first word of the run shares "
                    f"packet {retry.packets[0]} with a stale one")
        await self.wait_idle(0, self.run_cycles(run, sessions, plan.config))
        self.check_pulses(retry, label)
        self.check_run_edges(retry, label)
        await self.check_results(retry, label)
        await self.check_stream_status(retry, label, rx=len(words))

    async def silent_tester(self):
        label = "tester stops sending"
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=1)
        sessions = [self.topup(run, 3, checkpoint=1)]
        self.with_goldens(run, sessions)
        init = self.model.init_eff(run, sessions[0])
        slices = min(self.params["MAX_CHAIN_LEN"] - 4, stream.AHEAD_WORDS - init)
        plan = self.plan(0, run, sessions, receive_only(), abort=(0, -1, "timeout"))
        await self.enable_stream([plan.config, None], 1)
        await self.program(0, run, sessions)
        await self.start(plan)
        self.schedule(plan, stream.topup_words(self.model, run, sessions)[:init + slices])
        await self.wait_idle(0, 4096)
        self.check_pulses(plan, label, shift_pulses=slices)
        self.check_exit(plan, label, self.pending_edges(plan, "timeout"))
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=init + slices)


    async def overrun_refusal(self):
        """Words sent in pin mode with nobody taking them overrun the receive FIFO, and START
        in stream mode is refused with code 20."""
        label = "overrun flag set"
        run = Globals(sessions=2, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        sessions = [self.topup(run, 2), self.topup(run, 2)]
        config = StreamConfig(source=0, node_enable=1, receive=1, packet_cycles=1)
        await self.enable_stream([config, None], 1)
        field = stream.Field.of(config, self.channels)
        first = self.env.next_packet()
        words = [self.rng.getrandbits(self.channels) for _ in range(stream.RX_DEPTH + 8)]
        self.env.bus.builder.put_schedule(field, range(first, first + len(words)), words)
        await Timer((len(words) + 16) * PERIOD_PS, unit="ps")
        apb = self.die(0).apb
        status = await apb.read(regs.STREAM_STATUS)
        self.expect(status & regs.STREAM_OVERRUN, f"{label}: STREAM_STATUS {status:#x} after "
                    f"{len(words)} words with no run")
        sticky = await apb.read(regs.STICKY)
        self.expect(sticky == regs.STICKY_STREAM_ERROR, f"{label}: STICKY {sticky:#x} in pin "
                    f"mode, expected only bit 7")
        await self.clear_sticky(0)
        await apb.write(regs.STREAM_CTRL, regs.STREAM_SOURCE | regs.STREAM_NODE_ENABLE)
        stream_config = StreamConfig(source=1, node_enable=1, receive=1, packet_cycles=1,
                                     overrun=1)
        await self.program(0, run, sessions)
        plan = self.plan(0, run, sessions, stream_config)
        self.expect(plan.result.error_code == config_check.STREAM_OVERRUN, f"{label}: the model "
                    f"gives code {plan.result.error_code}")
        await self.start(plan)
        await self.wait_idle(0, 1024)
        die = self.die(0)
        requests = die.logs["rst_req"].bit_rises(0, plan.start_edge)
        entered = die.logs["cut_test_mode"].high_since(die.clock.edge_time(plan.start_edge))
        self.expect(not requests and not entered, f"{label}: the refused run entered test mode")
        await self.check_results(plan, label)

        # Clearing the node enable clears the flag
        await apb.write(regs.STREAM_CTRL, 0)
        await Timer(16 * PERIOD_PS, unit="ps")
        status = await apb.read(regs.STREAM_STATUS)
        self.expect(status == 0, f"{label}: STREAM_STATUS {status:#x} after the node enable "
                    "cleared")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamInitAbortTest(AbortScenarios):
    """ABORT and timeout in an INIT wait on a capture slot."""

    async def scenario(self):
        for source in ("key", "timeout"):
            await self.init_wait(source)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamStaleWordsTest(AbortScenarios):
    """START with words in the receive FIFO: a retry after an aborted run with stale words,
    and a refusal with code 20 after words overran the FIFO in pin mode."""

    async def scenario(self):
        await self.retry()
        await self.overrun_refusal()


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamWaitAbortTest(AbortScenarios):
    """ABORT and timeout in a load wait and in a raw-unload wait, a tester that stops
    sending, and a top-up run after the aborted raw unloads."""

    async def scenario(self):
        for source in ("key", "timeout"):
            await self.load_wait(source)
        await self.silent_tester()
        for source in ("key", "timeout"):
            await self.raw_wait(source)
        await self.topup_after_abort()

    async def topup_after_abort(self):
        """A whole top-up run after a re-run that an abort ended in a raw-unload wait."""
        label = "top-up after an aborted raw unload"
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        sessions = [self.topup(run, 4, checkpoint=2)]
        self.with_goldens(run, sessions)
        plan = self.plan(0, run, sessions, receive_only())
        edges = {0: self.take_edges(plan)}
        await self.enable_stream([plan.config, None], 1)
        await self.run_plans([plan], label, take_edges=edges)
        self.check_quiet_channels(plan, label)
        self.check_pulses(plan, label)
        self.check_run_edges(plan, label)
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=len(plan.words))


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamPinsAfterAbortTest(AbortScenarios):
    """chan_out and chan_strobe stay low when the channel source returns to the pins after a
    re-run that an abort ended in a raw-unload wait."""

    async def scenario(self):
        for source in ("key", "timeout", "key"):
            plan, last_word = await self.raw_wait(source)
            label = f"pins after {source} in a raw-unload wait"
            self.progress(f"{label}: the last raw word put was {last_word:#x}"
                          if last_word is not None else f"{label}: no raw word was put")
            await self.pins_quiet(plan, label)

    async def pins_quiet(self, plan, label):
        die = self.die(plan.die)
        since = now()
        transfer = await die.apb.write(regs.STREAM_CTRL, 0)
        await Timer(64 * PERIOD_PS, unit="ps")
        for name in ("chan_out", "chan_strobe"):
            changes = [(die.clock.cycle_at(t), value) for t, value in die.logs[name].changes
                       if t >= since]
            self.expect(not any(value for _, value in changes), f"{label}: {name} changed to "
                        f"{changes[:3]} (edge, value) in mission mode, STREAM_CTRL cleared at "
                        f"edge {transfer.complete_edge}")


# Emptying handshakes and a held transmit FIFO


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamEmptyingTest(StreamTest):
    """Raw words piled up in the transmit FIFO before the sync, receive words that reach
    the node while START empties the receive FIFO, and START right after the node enable
    falls."""

    # Last write edge after S of a stale word. The emptying request and its answer cross
    # three two-flop synchronizers before the write side takes words again, so a word
    # written by S + 5 is still emptied or dropped.
    STALE_LAST_WRITE = 5
    STALE_HELD = 8
    LONGEST_EMPTYING = 12

    async def scenario(self):
        await self.raw_before_sync()
        await self.words_across_start()
        await self.start_after_disable()

    def topup_run(self, patterns=3):
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        sessions = [self.topup(run, patterns, checkpoint=1)]
        self.with_goldens(run, sessions)
        return run, sessions

    def stale_words(self, count):
        return [self.rng.getrandbits(self.channels) for _ in range(count)]

    async def raw_before_sync(self):
        """A re-run at 1-cycle packets fills the transmit FIFO while the tester withholds
        the sync, and the node then sends a raw word in every packet."""
        label = "raw words before the sync"
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        sessions = self.rerun_sessions()
        config = transmit_only(packet_cycles=1)
        plan = self.plan(0, run, sessions, config)
        await self.enable_nodes([config, None], 1)
        await self.program(0, run, sessions)
        await self.start(plan)

        # Wait for the raw unload to fill the transmit FIFO and stop
        apb = self.die(0).apb
        pushed = 0
        for _ in range(self.run_cycles(run, sessions, config) // POLL_CYCLES):
            pushed = await apb.read(regs.STREAM_TX_COUNT)
            if pushed >= stream.TX_DEPTH:
                break
            await Timer(POLL_CYCLES * PERIOD_PS, unit="ps")
        await Timer(4 * POLL_CYCLES * PERIOD_PS, unit="ps")
        pushed = await apb.read(regs.STREAM_TX_COUNT)
        self.expect(pushed == stream.TX_DEPTH, f"{label}: {pushed} raw words put before the "
                    f"sync, expected the transmit FIFO's {stream.TX_DEPTH}")
        self.progress(f"{label}: {pushed} raw words held, sending the sync")

        # Sync and let the node drain the FIFO one word per packet
        monitors = await self.sync_stream([config, None], 1)
        await self.wait_idle(0, self.run_cycles(run, sessions, config))
        await Timer(TX_DRAIN_PACKETS * PERIOD_PS, unit="ps")
        expected = self.check_raw(plan, monitors[0], label)
        first = monitors[0].packets[:stream.TX_DEPTH]
        self.expect(first == list(range(first[0], first[0] + len(first))) if first else False,
                    f"{label}: the held words left in packets {first}, not one per packet")
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=0, tx=len(expected))

    async def words_across_start(self):
        """Stale words in every packet up to and just after START, and then the run's own
        words on the tester schedule."""
        label = "words across START"
        run, sessions = self.topup_run()
        plan = self.plan(0, run, sessions, receive_only())
        await self.enable_stream([plan.config, None], 1)
        await self.program(0, run, sessions)
        field = stream.Field.of(plan.config, self.channels)
        builder = self.env.bus.builder

        # Keep a stale word in every packet until START is accepted
        started = cocotb.start_soon(self.start(plan))
        stale = 0
        while not started.done():
            packet = self.env.next_packet(lead_cycles=1)
            if packet not in builder.packets:
                builder.put(packet, field, self.stale_words(1)[0])
                stale += 1
            await Timer(PERIOD_PS, unit="ps")
        await started

        # Go on with stale words while the emptying runs
        write_edge = self.env.write_edge(0, field, self.env.bus.format, plan.start_edge)
        packet = self.env.next_packet(lead_cycles=1)
        late = []
        while write_edge(packet) <= self.STALE_LAST_WRITE:
            if packet not in builder.packets:
                builder.put(packet, field, self.stale_words(1)[0])
                late.append(write_edge(packet))
            packet += 1
        self.progress(f"{label}: {stale} stale words up to START at edge {plan.start_edge}, "
                      f"{len(late)} after it written at S + {late}")
        self.expect(late, f"{label}: no stale word could be sent after START")

        last_stale = max(builder.packets)
        words = stream.topup_words(self.model, run, sessions)
        self.schedule(plan, words, self.take_edges(plan))
        self.expect(plan.packets[0] > last_stale, f"{label}: the first word of the run shares "
                    f"packet {plan.packets[0]} with a stale one")
        await self.wait_idle(0, self.run_cycles(run, sessions, plan.config))
        self.check_pulses(plan, label)
        self.check_run_edges(plan, label)
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=len(words))

    async def start_after_disable(self):
        """Words held in the receive FIFO, then the node enable cleared and START written
        soon after, so that the refused START empties the FIFO again while the emptying of
        the disable ends."""
        label = "START after the node disable"
        run, sessions = self.topup_run()
        config = receive_only()
        await self.enable_stream([config, None], 1)
        await self.program(0, run, sessions)
        field = stream.Field.of(config, self.channels)
        first = self.env.next_packet()
        self.env.bus.builder.put_schedule(field, range(first, first + self.STALE_HELD),
                                          self.stale_words(self.STALE_HELD))
        await Timer((self.STALE_HELD + 16) * PERIOD_PS, unit="ps")

        # Clear the node enable and write START after a few cycles, at every gap up to the
        # longest emptying, with the node enabled again in between
        apb = self.die(0).apb
        disabled = replace(config, node_enable=0)
        for gap in range(self.LONGEST_EMPTYING + 1):
            if gap:
                await apb.write(regs.STREAM_CTRL, config.ctrl_word())
                await Timer(16 * PERIOD_PS, unit="ps")
            refused = self.plan(0, run, sessions, disabled)
            self.expect(refused.result.error_code == config_check.STREAM_RX_OFF, f"{label}: "
                        f"the model gives code {refused.result.error_code}")
            transfer = await apb.write(regs.STREAM_CTRL, disabled.ctrl_word())
            self.expect(not transfer.pslverr, f"{label}: the node disable was refused")
            if gap:
                await Timer(gap * PERIOD_PS, unit="ps")
            await self.start(refused)
            await self.wait_idle(0, 1024)
            await self.check_results(refused, f"{label}, {gap} cycles")
            status = await apb.read(regs.STREAM_STATUS)
            self.expect(status == 0, f"{label}: STREAM_STATUS {status:#x} with the node off")
            count = await apb.read(regs.STREAM_RX_COUNT)
            self.expect(count == 0, f"{label}: STREAM_RX_COUNT {count} after the refused START")
        self.progress(f"{label}: START refused at gaps of 0 to {self.LONGEST_EMPTYING} cycles "
                      "after the node disable")

        # The next run finds the receive FIFO empty
        label = "run after the refused START"
        plan = self.plan(0, run, sessions, config)
        edges = {0: self.take_edges(plan)}
        await self.enable_stream([config, None], 1)
        await self.run_plans([plan], label, take_edges=edges)
        self.check_pulses(plan, label)
        self.check_run_edges(plan, label)
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=len(plan.words))


# Configuration and registers


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamConfigTest(StreamTest):
    """START refused with codes 19 to 24, each with nothing started."""

    async def scenario(self):
        run = Globals(sessions=2, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        topup = self.topup(run, 2)
        rerun = self.rerun_sessions()
        width = self.width
        field_bits = self.channels + 1
        fits = -(-2 * field_bits // width)
        cases = [
            ("timeout off", Globals(sessions=1, div_sel=0, timeout=0), [topup],
             receive_only(), fits),
            ("field past the end", run, [topup, topup],
             receive_only(offset=fits * width - field_bits + 1), fits),
            ("node off for top-up", run, [topup, topup],
             StreamConfig(source=1, node_enable=0, receive=1), fits),
            ("receive part off", run, [topup, topup], transmit_only(), fits),
            ("node off for re-run", Globals(sessions=1, div_sel=0, timeout=0xFFFF, seeds=self.seeds()),
             rerun, StreamConfig(source=1, node_enable=0, transmit=1), fits),
            ("transmit part off", Globals(sessions=1, div_sel=0, timeout=0xFFFF, seeds=self.seeds()),
             rerun, receive_only(), fits),
            ("bandwidth, PACKET_CYCLES above DIV", run, [topup, topup], receive_only(), 3),
            ("bandwidth, INIT above 16", run, [self.bist(2), self.topup(run, 2, init=17)],
             receive_only(), 1),
            ("top-up after a re-run, PACKET_CYCLES above DIV", Globals(sessions=2, div_sel=0, timeout=0xFFFF,
                                                             seeds=self.seeds()),
             [Session(mode=regs.MODE_RERUN, diag_session=2, diag_interval=0), topup,
              self.bist(4)], both_parts(), 4),
        ]
        for label, case_run, sessions, config, packet_cycles in cases:
            await self.refused(label, case_run, sessions, config, packet_cycles)


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamRegisterTest(StreamTest):
    """Stream registers: reset values, node fields locked while enabled, writes refused while
    busy, read-only words."""

    async def scenario(self):
        apb = self.die(0).apb
        for addr, register in regs.STREAM_REGISTERS.items():
            value = await apb.read(addr)
            self.expect(value == register.reset, f"{register.name} resets to {value:#x}")
        param4 = await apb.read(regs.PARAM4)
        self.expect(param4 >> 24 & 0x3F == self.width, f"PARAM4 {param4:#x} gives SSN_WIDTH "
                    f"{param4 >> 24 & 0x3F}, expected {self.width}")

        # Every field of STREAM_NODE while the node is enabled
        node = StreamConfig(source=1, node_enable=1, receive=1, transmit=0, packet_cycles=3,
                            offset=5)
        await apb.write_all(regs.stream_writes(node))
        before = await apb.read(regs.STREAM_NODE)
        fields = [1 << 0, 1 << 1, 0xFF << regs.STREAM_PACKET_LSB, 0x1FFF << regs.STREAM_OFFSET_LSB]
        for mask in fields:
            for strobe in (0xF, 1 << (mask.bit_length() - 1) // 8):
                transfer = await apb.write(regs.STREAM_NODE, before ^ mask, strb=strobe)
                self.expect(transfer.pslverr, f"STREAM_NODE write of {mask:#x} with strobe "
                            f"{strobe:x} accepted while the node is enabled")
                value = await apb.read(regs.STREAM_NODE)
                self.expect(value == before, f"STREAM_NODE {value:#x} after a refused write, "
                            f"was {before:#x}")

        # STREAM_CTRL stays writable, and clearing the enable unlocks STREAM_NODE
        transfer = await apb.write(regs.STREAM_CTRL, regs.STREAM_NODE_ENABLE)
        self.expect(not transfer.pslverr, "STREAM_CTRL write refused while idle")
        await apb.write(regs.STREAM_CTRL, 0)
        transfer = await apb.write(regs.STREAM_NODE, before ^ fields[2])
        value = await apb.read(regs.STREAM_NODE)
        self.expect(not transfer.pslverr and value == before ^ fields[2],
                    f"STREAM_NODE {value:#x} after a write with the node off")

        # Read-only words
        for addr in (regs.STREAM_STATUS, regs.STREAM_RX_COUNT, regs.STREAM_TX_COUNT):
            transfer = await apb.write(addr, 0xFFFFFFFF)
            self.expect(transfer.pslverr, f"write to read-only {addr:#06x} accepted")

        # Writes while busy, every stream register refused and reads answered
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        sessions = [self.topup(run, 2)]
        self.with_goldens(run, sessions)
        config = receive_only()
        plan = self.plan(0, run, sessions, config)
        await self.enable_stream([config, None], 1)
        await self.program(0, run, sessions)
        await self.start(plan)
        self.schedule(plan, stream.topup_words(self.model, run, sessions), self.take_edges(plan))
        node_word = await apb.read(regs.STREAM_NODE)
        self.expect(node_word == config.node_word(), f"STREAM_NODE reads {node_word:#x} while busy")
        for addr in (regs.STREAM_CTRL, regs.STREAM_NODE):
            old = await apb.read(addr)
            transfer = await apb.write(addr, 0)
            value = await apb.read(addr)
            self.expect(transfer.pslverr and value == old,
                        f"write to {addr:#06x} while busy: PSLVERR {transfer.pslverr}, "
                        f"{value:#x} after, {old:#x} before")
        await self.wait_idle(0, self.run_cycles(run, sessions, config))
        self.check_pulses(plan, "register test run")
        await self.check_results(plan, "register test run")
        await self.check_stream_status(plan, "register test run", rx=len(plan.words))


# Resets


class ResetScenarios(StreamTest):
    """Resets of one die during the other's stream run, and an overrun."""

    async def pulse_reset(self, die_index, cycles=12):
        """Hold rst_n low, then access the die in the first cycle that it accepts."""
        die = self.die(die_index)
        clk = die.signal("clk")
        await FallingEdge(clk)
        die.signal("rst_n").value = 0
        for _ in range(cycles):
            await FallingEdge(clk)
        die.signal("rst_n").value = 1
        self.last_results.pop(die_index, None)
        release = die.clock.edge
        for _ in range(2):
            await RisingEdge(clk)

        # The setup phase falls in the cycle after the second edge after the release
        transfer = await die.apb.access(False, regs.STREAM_STATUS)
        self.expect(not transfer.pslverr and transfer.prdata == 0,
                    f"die {die_index}: first access after rst_n (released before edge "
                    f"{release + 1}) completed at edge {transfer.complete_edge} with PSLVERR "
                    f"{transfer.pslverr}, STREAM_STATUS {transfer.prdata:#x}")
        ctrl = await die.apb.read(regs.STREAM_CTRL)
        self.expect(ctrl == 0, f"die {die_index}: STREAM_CTRL {ctrl:#x} after rst_n")

    async def raw_unload_run(self, label, run_die, disturb):
        """A re-run on one die, transmitting beside the other die's in part, disturbed once
        20 raw words have arrived."""
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=1, timeout=0xFFFF)
        sessions = self.rerun_sessions()
        part = self.channels + 1
        packet_cycles = shared_packet(self.channels, self.width)
        configs = [None, None]
        configs[run_die] = transmit_only(part * run_die, packet_cycles)
        configs[1 - run_die] = receive_only(part * (1 - run_die), packet_cycles)
        plan = self.plan(run_die, run, sessions, configs[run_die])
        monitors = await self.enable_stream(configs, packet_cycles)
        await self.program(run_die, run, sessions)
        await self.start(plan)
        while len(monitors[run_die].words) < 20:
            await Timer(32 * PERIOD_PS, unit="ps")
        await disturb()
        await self.wait_idle(run_die, self.run_cycles(run, sessions, configs[run_die]))
        await Timer(64 * PERIOD_PS, unit="ps")
        expected = self.check_raw(plan, monitors[run_die], label)
        self.check_run_edges(plan, label)
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=0, tx=len(expected))

    async def reset_during_raw_unload(self, run_die):
        await self.raw_unload_run(f"rst_n of die {1 - run_die} during die {run_die}'s raw unload",
                                  run_die, lambda: self.pulse_reset(1 - run_die))

    async def tap_reset_during_raw_unload(self):
        label = "TAP reset of die 0 during its raw unload"

        async def tap_reset():
            die = self.die(0)
            ctrl = await die.apb.read(regs.STREAM_CTRL)
            node = await die.apb.read(regs.STREAM_NODE)
            die.signal("trst_n").value = 0
            await Timer(4 * PERIOD_PS, unit="ps")
            die.signal("trst_n").value = 1

            # Read the stream registers in the first cycle after trst_n rises
            transfer = await die.apb.access(False, regs.STREAM_CTRL)
            self.expect(not transfer.pslverr and transfer.prdata == ctrl,
                        f"{label}: first access after trst_n gave STREAM_CTRL "
                        f"{transfer.prdata:#x} with PSLVERR {transfer.pslverr}, was {ctrl:#x}")

            # Hold TMS high for five TCK cycles and more
            die.signal("tms").value = 1
            for _ in range(6):
                die.signal("tck").value = 1
                await Timer(2 * PERIOD_PS, unit="ps")
                die.signal("tck").value = 0
                await Timer(2 * PERIOD_PS, unit="ps")
            after = await die.apb.read(regs.STREAM_NODE)
            status = await die.apb.read(regs.STREAM_STATUS)
            self.expect(after == node, f"{label}: STREAM_NODE {after:#x} after the TAP reset, "
                        f"was {node:#x}")
            self.expect(status == regs.STREAM_IN_STEP | regs.STREAM_NODE_ON,
                        f"{label}: STREAM_STATUS {status:#x} after the TAP reset")
        await self.raw_unload_run(label, 0, tap_reset)

    async def overrun(self):
        """Words sent far ahead of the schedule overrun the receive FIFO in the lead-in."""
        label = "overrun"
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        sessions = [self.topup(run, 3, checkpoint=1)]
        self.with_goldens(run, sessions)
        plan = self.plan(0, run, sessions, receive_only(), abort=(0, -1, "stream"), overrun=True)
        await self.enable_stream([plan.config, None], 1)
        await self.program(0, run, sessions)
        await self.start(plan)
        words = stream.topup_words(self.model, run, sessions)
        self.schedule(plan, words[:20])
        die = self.die(0)
        await self.wait_change(die, "cut_test_mode", plan.start_edge)
        field = stream.Field.of(plan.config, self.channels)
        first = self.env.next_packet()
        self.env.bus.builder.put_schedule(field, range(first, first + 20), words[20:40])
        await self.wait_idle(0, 4096)
        self.check_pulses(plan, label, shift_pulses=0)
        await self.check_results(plan, label)
        status = await die.apb.read(regs.STREAM_STATUS)
        self.expect(status & regs.STREAM_OVERRUN, f"{label}: STREAM_STATUS {status:#x}")

    async def reset_during_topup(self, run_die):
        reset_die = 1 - run_die
        label = f"rst_n of die {reset_die} during die {run_die}'s top-up"
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=1, timeout=0xFFFF)
        sessions = [self.topup(run, 24, checkpoint=6)]
        self.with_goldens(run, sessions)
        configs, packet_cycles = topup_layout(self.channels, self.width)
        plan = self.plan(run_die, run, sessions, configs[run_die])
        edges = {run_die: self.take_edges(plan)}
        await self.enable_stream(configs, packet_cycles)

        async def disturb():
            await Timer(600 * PERIOD_PS, unit="ps")
            await self.pulse_reset(reset_die)

        disturber = cocotb.start_soon(disturb())
        await self.run_plans([plan], label, take_edges=edges)
        await disturber
        self.check_pulses(plan, label)
        self.check_run_edges(plan, label)
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=len(plan.words))


    async def reset_during_own_topup(self):
        """rst_n of die 0 during its own top-up, beside die 1's top-up."""
        label = "rst_n of die 0 during its own top-up"
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=1, timeout=0xFFFF)
        configs, packet_cycles = topup_layout(self.channels, self.width)
        plans = []
        for die in range(2):
            die_run = replace(run)
            sessions = [self.topup(die_run, 24, checkpoint=6)]
            self.with_goldens(die_run, sessions)
            plans.append(self.plan(die, die_run, sessions, configs[die]))
        await self.enable_stream(configs, packet_cycles)
        for plan in plans:
            await self.program(plan.die, plan.run, plan.sessions)
        await Combine(*[cocotb.start_soon(self.start(plan)) for plan in plans])
        for plan in plans:
            self.schedule(plan, stream.topup_words(self.model, plan.run, plan.sessions),
                          self.take_edges(plan))

        # Reset die 0 in its first loads
        die = self.die(0)
        await Timer(600 * PERIOD_PS, unit="ps")
        self.expect(die.logs["cut_test_mode"].value_at(now()), f"{label}: die 0 is not in test "
                    "mode before the reset")
        since = now()
        await self.pulse_reset(0)
        reset = RunPlan(0, plans[0].run, plans[0].sessions, configs[0], RunResult(
            records=[ResultRecord() for _ in range(self.params["NUM_SESSIONS"])]))
        reset.start_edge = plans[0].start_edge
        self.expect(not die.logs["cut_test_mode"].value_at(now()) and not
                    die.logs["rst_req"].high_since(since), f"{label}: die 0 still in test mode "
                    "or requested a reset")
        for addr in (regs.STREAM_NODE, regs.STREAM_STATUS, regs.STREAM_RX_COUNT):
            value = await die.apb.read(addr)
            self.expect(value == regs.STREAM_REGISTERS[addr].reset, f"{label}: "
                        f"{regs.STREAM_REGISTERS[addr].name} {value:#x} after the reset")
        await self.check_results(reset, label)

        # Die 1 runs on as if nothing happened
        plan = plans[1]
        await self.wait_idle(1, self.run_cycles(plan.run, plan.sessions, plan.config))
        die_label = f"{label}, die 1"
        self.check_pulses(plan, die_label)
        self.check_run_edges(plan, die_label)
        await self.check_results(plan, die_label)
        await self.check_stream_status(plan, die_label, rx=len(plan.words))


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamResetTest(ResetScenarios):
    """rst_n of each die during the other's top-up, with an access in the first cycle after
    it, rst_n of die 0 during its own top-up, and an overrun from a schedule that runs too
    far ahead."""

    async def scenario(self):
        for run_die in (1, 0):
            await self.reset_during_topup(run_die)
        await self.reset_during_own_topup()
        await self.overrun()


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamRawResetTest(ResetScenarios):
    """rst_n of each die during the other's raw unload, and a TAP reset of die 0 during its
    own raw unload."""

    async def scenario(self):
        for run_die in (0, 1):
            await self.reset_during_raw_unload(run_die)
        await self.tap_reset_during_raw_unload()


# First use of the FIFOs


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamFirstUseTest(ResetScenarios):
    """The first words of both FIFOs after rst_n: a top-up run on die 0 whose tester sends a
    word late, beside a re-run on die 1 whose raw words are the first that its transmit FIFO
    holds. Then an INIT word of a capture window sent long after its edge."""

    LATE_CYCLES = 32
    LONG_WAIT_CYCLES = 300

    async def scenario(self):
        # Wait for INIT word 0 of the lead-in in the first runs after power-on
        await self.late_word("INIT word 0", lambda run, session: 0, self.LATE_CYCLES)

        # Wait for slice 0 of load 0 after rst_n of both dies
        for die in (0, 1):
            await self.pulse_reset(die)
        await self.late_word("slice 0", lambda run, session: self.model.init_eff(run, session),
                             self.LATE_CYCLES)

        # Wait long for an INIT word on a capture slot of window 0
        await self.late_word("INIT word of window 0", lambda run, session: self.init_split(
            run, session)[0], self.LONG_WAIT_CYCLES)

    async def late_word(self, name, late_word, late_cycles):
        label = f"{name} {late_cycles} cycles late"
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=1, timeout=0xFFFF)
        sessions = [self.topup(run, 8, checkpoint=4)]
        self.with_goldens(run, sessions)
        rerun_run = Globals(sessions=1, seeds=self.seeds(), div_sel=1, timeout=0xFFFF)
        rerun_sessions = self.rerun_sessions()
        part = self.channels + 1
        packet_cycles = shared_packet(self.channels, self.width)
        configs = [receive_only(0, packet_cycles), transmit_only(part, packet_cycles)]
        topup = self.plan(0, run, sessions, configs[0])
        rerun = self.plan(1, rerun_run, rerun_sessions, configs[1])
        monitors = await self.enable_stream(configs, packet_cycles)
        await self.program(0, run, sessions)
        await self.program(1, rerun_run, rerun_sessions)
        await Combine(cocotb.start_soon(self.start(topup)), cocotb.start_soon(self.start(rerun)))

        # Send the words before the late one on the schedule and the rest after a wait
        words = stream.topup_words(self.model, run, sessions)
        late = late_word(run, sessions[0])
        held = self.held_schedule(topup, words, {late: late_cycles})
        _, take_edge, written = held[0]
        self.progress(f"{label}: word {late} written at S + {written}, taken at S + "
                      f"{take_edge} on time")

        await Combine(*[cocotb.start_soon(self.wait_idle(plan.die, self.run_cycles(
            plan.run, plan.sessions, plan.config) + late_cycles)) for plan in (topup, rerun)])
        await Timer(64 * PERIOD_PS, unit="ps")

        # The top-up run waits for the late word and then keeps its pin-mode pulses
        die_label = f"{label}, die 0"
        self.check_moved_pulses(topup, die_label, held)
        self.check_quiet_channels(topup, die_label)
        await self.check_results(topup, die_label)
        await self.check_stream_status(topup, die_label, rx=len(words), tx=0)

        # Every out part before the first raw word is empty
        die_label = f"{label}, die 1"
        expected = self.check_raw(rerun, monitors[1], die_label)
        self.check_run_edges(rerun, die_label)
        await self.check_results(rerun, die_label)
        await self.check_stream_status(rerun, die_label, rx=0, tx=len(expected))


# Long tester pauses


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamLongPauseTest(StreamTest):
    """Top-up runs on die 0 at DIV 2 on 1-cycle packets whose tester pauses for longer than
    255 cycles, with die 1's node off. In a session of one pattern INIT word 1 of load 1
    comes 100 cycles after its take edge and load 1's slice 0 248 cycles after its own, so
    slice 0 is presented past both the pin-mode edge and the second edge after the last
    INIT step, about 257 cycles after W0. Then a longer session pauses for 280 to 511
    cycles before an INIT word, slice 0 or another slice of random loads."""

    RANDOM_PATTERNS = 6
    RANDOM_LOADS = 4
    SHORTEST_PAUSE = 280
    LONGEST_PAUSE = 511

    # Crossing of a word from its write edge to the edge that takes it, as the run moves
    CROSSING_CYCLES = 3

    async def scenario(self):
        config = receive_only(0, 1)

        # Hold back INIT word 1 and slice 0 of load 1
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        sessions = [self.topup(run, 1, checkpoint=1)]
        init = self.model.init_eff(run, sessions[0])
        per_load = init + self.params["MAX_CHAIN_LEN"]
        await self.paused_run("INIT word 1 and slice 0 of load 1 held back", run, sessions,
                              config, {per_load + 1: 100, per_load + init: 248})

        # Pause before random words of random loads
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        sessions = [self.topup(run, self.RANDOM_PATTERNS, checkpoint=2)]
        await self.paused_run("random pauses", run, sessions, config,
                              self.random_pauses(run, sessions[0]))

    def random_pauses(self, run, session):
        """A pause in each of some random loads, at a random INIT word, at slice 0 or at a
        random later slice, counted from the word's take edge in a run without waits."""
        init = self.model.init_eff(run, session)
        length = self.params["MAX_CHAIN_LEN"]
        loads = sorted(self.rng.sample(range(session.patterns + 1), self.RANDOM_LOADS))
        kinds = ["INIT word", "slice 0", "slice 0", "later slice"]
        self.rng.shuffle(kinds)
        pauses, late = {}, 0
        for load, kind in zip(loads, kinds):
            index = {"INIT word": self.rng.randrange(init), "slice 0": init,
                     "later slice": init + self.rng.randrange(1, length)}[kind]
            pause = self.rng.randint(self.SHORTEST_PAUSE, self.LONGEST_PAUSE)
            late += pause
            pauses[load * (init + length) + index] = late
            self.progress(f"random pauses: {pause} cycles at the {kind} of load {load}, "
                          f"word {index} of the load")
            late += self.CROSSING_CYCLES
        return pauses

    async def paused_run(self, label, run, sessions, config, pauses):
        """One top-up run with held words, against the model and the moved timeline."""
        self.with_goldens(run, sessions)
        plan = self.plan(0, run, sessions, config)
        await self.enable_stream([config, None], config.packet_cycles)
        await self.program(0, run, sessions)
        await self.start(plan)
        words = stream.topup_words(self.model, run, sessions)
        held = self.held_schedule(plan, words, pauses)
        for word, take_edge, written in held:
            self.progress(f"{label}: word {word} written at S + {written}, "
                          f"{written - take_edge} cycles after its take edge")
        await self.wait_idle(0, self.run_cycles(run, sessions, config) + max(pauses.values()))
        await Timer(64 * PERIOD_PS, unit="ps")

        # Pulses and exit request moved by the waits, records of the model
        delay = self.check_moved_pulses(plan, label, held)
        if delay is not None:
            requests = self.die(0).logs["rst_req"].bit_rises(0, plan.start_edge)
            request = plan.start_edge + stream.StreamRunTimeline(
                run, sessions, self.params, config).stop() + 1 + delay
            self.expect(requests[:1] == [request], f"{label}: rst_req rose at edge "
                        f"{requests[:1]}, the stream run timing moved by {delay} gives {request}")
        self.check_quiet_channels(plan, label)
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=len(words), tx=0)
        self.progress(f"{label}: pulses, exit request, records and word count checked")


# Field positions


class FieldScenarios(StreamTest):
    """Fields that span bus cycles and end at the last bit of the packet."""

    FIELD_PATTERNS = 16

    async def longest_packet(self):
        """Raw unload from a field that ends at the last bit of a 256-cycle packet, with die 0
        passing the bus through with its node off."""
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=2, timeout=0xFFFF)
        sessions = self.rerun_sessions(target_patterns=2)
        packet_cycles = 256
        offset = packet_cycles * self.width - (self.channels + 1)
        config = transmit_only(offset, packet_cycles)
        label = f"raw unload at bits {offset} to {offset + self.channels} of 256 cycles"
        plan = self.plan(1, run, sessions, config)
        monitors = await self.enable_stream([None, config], packet_cycles)
        await self.run_plans([plan], label, early=True)
        await Timer(TX_DRAIN_PACKETS * packet_cycles * PERIOD_PS, unit="ps")
        expected = self.check_raw(plan, monitors[1], label)
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=0, tx=len(expected))
        self.progress(f"{label}: {packet_cycles}-cycle packets, so the raw unload waits")

    def spanning_layout(self):
        """Die 0's in part across the first two bus cycles and die 1's at the end of the
        packet, or die 1 alone on one lane."""
        part = self.channels + 1
        if self.width == 1:
            return [None, receive_only(0, part)], part
        packet_cycles = -(-(self.width + 2 * part - 1) // self.width)
        return [receive_only(self.width - 1, packet_cycles),
                receive_only(packet_cycles * self.width - part, packet_cycles)], packet_cycles

    async def spanning_topup(self):
        configs, packet_cycles = self.spanning_layout()
        probe = Session(mode=regs.MODE_TOPUP, domains=self.all_domains(), patterns=1,
                        init=FIELD_INIT, **FOUR_SLOTS)
        used = [config for config in configs if config is not None]
        divs = [div_sel for div_sel in (0, 1, 2) if all(
            config_check.bandwidth_ok(Globals(div_sel=div_sel, timeout=1), probe, config,
                                      self.params)
            and config_check.field_fits(config, self.params) for config in used)]
        if not self.expect(divs, f"no DIV passes the bandwidth rule for {packet_cycles}-cycle "
                           "packets on this build"):
            return
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=divs[0], timeout=0xFFFF)
        offsets = [config.offset for config in used]
        label = f"top-up with in parts at bits {offsets} of {packet_cycles} cycles, DIV {run.div}"
        plans = []
        for die, die_config in enumerate(configs):
            if die_config is None:
                continue
            die_run = replace(run)
            sessions = [self.topup(die_run, self.FIELD_PATTERNS, init=FIELD_INIT, checkpoint=4)]
            self.with_goldens(die_run, sessions)
            plans.append(self.plan(die, die_run, sessions, die_config))
        edges = {plan.die: self.take_edges(plan) for plan in plans}
        await self.enable_stream(configs, packet_cycles)
        await self.run_plans(plans, label, take_edges=edges)
        for plan in plans:
            die_label = f"{label}, die {plan.die}"
            self.expect(plan.result.error_code == 0, f"{die_label}: the model refuses the run "
                        f"with code {plan.result.error_code}")
            self.check_pulses(plan, die_label)
            self.check_run_edges(plan, die_label)
            await self.check_results(plan, die_label)
            await self.check_stream_status(plan, die_label, rx=len(plan.words))


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamFieldTest(FieldScenarios):
    """Top-up through in parts that span two bus cycles and end at the packet's last bit."""

    async def scenario(self):
        await self.spanning_topup()


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamLongPacketTest(FieldScenarios):
    """Raw unload from a field at the last bits of a 256-cycle packet."""

    async def scenario(self):
        await self.longest_packet()


# TAP-started runs and memory sessions in stream mode


class DiePins:
    """One die's pins under the names of the one-die bench, for agents written for it."""

    def __init__(self, dut, prefix):
        self.__dict__.update(dut=dut, prefix=prefix)

    def __getattr__(self, name):
        return getattr(self.dut, self.prefix + name)


class DieJtagDriver(JtagDriver):
    """The JTAG driver on the TAP pins of its agent's die."""

    def start_of_simulation_phase(self):
        die = self.parent.index
        self.dut = DiePins(cocotb.top, f"d{die}_")
        self.rng = random.Random(0x7A9 + die)


class DieJtagMonitor(JtagMonitor):
    """The TAP monitor of one die, which its agent starts once the die is out of power-on
    reset, because the two-die bench has no power-on event of its own."""

    async def run_phase(self):
        pass


class DieJtagAgent(JtagAgent):
    """Driver and monitor on the TAP of the die whose index ends the agent's name. The
    monitor also checks every tdo bit against the register that its capture selected."""

    def build_phase(self):
        self.index = int(self.get_name()[-1])
        self.driver = DieJtagDriver("driver", self)
        self.monitor = DieJtagMonitor("monitor", self)

    async def start(self, period_ps=TCK_PERIOD_PS):
        self.monitor.prefix = f"die {self.index}: "
        self.monitor.check_registers = True
        cocotb.start_soon(self.monitor.follow(DiePins(cocotb.top, f"d{self.index}_")))
        await super().start(period_ps)


class DieBusMonitor(BusMonitor):
    """The memory command bus monitor of one die, started by the test after power-on."""

    async def run_phase(self):
        pass

    def start(self, die):
        block = getattr(cocotb.top, f"u_die{die.index}")
        cocotb.start_soon(self.follow(block, lambda: die.clock.edge))


class DieMemoryPorts(MemoryPorts):
    """Fault tables of one die's testbench memories."""

    def __init__(self, memories, die):
        super().__init__(memories)
        self.die = die

    def sram(self, index):
        return getattr(cocotb.top, f"u_die{self.die}").g_mem[index].u_sram


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamTapResetTest(AbortScenarios):
    """Top-up runs on die 0 configured and started through the TAP and aborted by a TAP
    reset, trst_n in a load wait, five TMS-high cycles in an INIT wait on a capture slot and
    both in an INIT wait of the lead-in, while die 1 runs a top-up started over APB. During
    each of die 1's runs its own TAP captures IDCODE and BYPASS, reads STATUS through the
    bridge and is reset, which that run must ignore. A monitor on each die checks tdo and
    tdo_en at every tck edge."""

    WAIT_CYCLES = 32
    NEIGHBOUR_PATTERNS = 32
    RESET_KINDS = ("trst_n", "tms")

    def build_phase(self):
        super().build_phase()
        self.taps = [DieJtagAgent(f"tap{index}", self) for index in range(2)]

    @property
    def tap(self):
        return self.taps[0].driver

    @property
    def port(self):
        return self.taps[0].port

    def check_phase(self):
        for agent in self.taps:
            for message in agent.driver.errors:
                self.fail(f"TAP of die {agent.index}: {message}")
            for message in agent.monitor.errors:
                self.fail(f"TAP monitor: {message}")
        super().check_phase()

    async def scenario(self):
        for agent in self.taps:
            await agent.start()
        tck_cycles = TCK_PERIOD_PS // PERIOD_PS
        self.progress(f"both dies: tck running at {TCK_PERIOD_PS / 1000:g} ns, {tck_cycles} clk "
                      "cycles, trst_n released")
        await self.tap_reset_run("trst_n", "load")
        await self.tap_reset_run("tms", "window")
        await self.tap_reset_run("tms", "lead-in")
        await self.tap_reset_run("trst_n", "lead-in")

        # Both monitors must have followed every scan
        for agent in self.taps:
            monitor = agent.monitor
            self.expect(monitor.edges_checked > 0 and monitor.bits_checked > 0,
                        f"die {agent.index}: the TAP monitor checked {monitor.edges_checked} "
                        f"tck edges and {monitor.bits_checked} tdo bits")
            self.progress(f"die {agent.index}: TAP monitor checked tdo_en at "
                          f"{monitor.edges_checked} tck edges and {monitor.bits_checked} tdo "
                          "bits against their registers")

    # Bridge accesses

    async def bridge(self, write, addr, data=0):
        """One access of die 0 through the SIB of its window, with only that SIB open so that
        the scans stay short."""
        sib, offset = window_of(addr)
        if [index for index in range(NUM_SIBS) if self.port.open[index]] != [sib]:
            await self.port.open_sibs({sib})
        return await self.port.access(sib, Request(write, offset, data))

    async def bridge_write_all(self, pairs, label):
        for addr, data in pairs:
            segment = await self.bridge(True, addr, data)
            self.expect(segment.status == STATUS_DONE, f"{label}: bridge write of {data:#x} to "
                        f"{addr:#06x} ended {segment.status_name}")

    async def bridge_read(self, addr, label):
        segment = await self.bridge(False, addr)
        self.expect(segment.status == STATUS_DONE, f"{label}: bridge read of {addr:#06x} ended "
                    f"{segment.status_name}")
        return segment.data

    async def enable_over_tap(self, configs, packet_cycles, label):
        """enable_stream with die 0's stream registers written and read through SIB 8."""
        await self.bridge_write_all([(regs.STREAM_CTRL, 0)], label)
        await self.die(1).apb.write(regs.STREAM_CTRL, 0)
        self.env.bus.stop_stream()
        await Timer(8 * PERIOD_PS, unit="ps")
        for config in configs:
            config.packet_cycles = packet_cycles
        await self.bridge_write_all(regs.stream_writes(configs[0]), label)
        await self.die(1).apb.write_all(regs.stream_writes(configs[1]))
        await self.wait_node_on(0, lambda address: self.bridge_read(address, label))
        await self.wait_node_on(1)
        await Timer(8 * PERIOD_PS, unit="ps")
        await self.sync_stream(configs, packet_cycles)

    async def bridge_start(self, plan, label):
        """START through SIB 0 while STATUS is polled over APB. Returns the edges between
        which START was accepted: one before the last idle read completed, and the completion
        of the first busy read."""
        apb = self.die(plan.die).apb
        reads = []

        async def poll():
            while True:
                transfer = await apb.access(False, regs.STATUS)
                reads.append(transfer)
                if transfer.prdata & regs.STATUS_BUSY:
                    return

        poller = cocotb.start_soon(poll())
        segment = await self.bridge(True, regs.CTRL, regs.START_KEY)
        self.expect(segment.status == STATUS_DONE, f"{label}: START through the bridge ended "
                    f"{segment.status_name}")
        await poller
        busy = reads[-1]
        self.expect(busy.prdata & regs.STATUS_FROM_TAP, f"{label}: STATUS {busy.prdata:#x} of "
                    "the run started through the bridge lacks bit 2")
        earliest = reads[-2].complete_edge - 1 if len(reads) > 1 else 0
        plan.start_edge = busy.complete_edge
        return earliest, busy.complete_edge

    # Scenario

    def neighbour(self, config):
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=1, timeout=0xFFFF)
        sessions = [self.topup(run, self.NEIGHBOUR_PATTERNS, checkpoint=8)]
        self.with_goldens(run, sessions)
        return self.plan(1, run, sessions, config)

    async def tap_reset_run(self, kind, wait):
        place = {"load": "a load wait", "window": "an INIT wait of capture window 0",
                 "lead-in": "an INIT wait of the lead-in"}[wait]
        label = f"{kind} TAP reset of die 0 in {place}"
        configs, packet_cycles = topup_layout(self.channels, self.width)
        run = Globals(sessions=1, seeds=self.seeds(), div_sel=0, timeout=0xFFFF)
        if wait == "load":
            sessions = [self.topup(run, 3, checkpoint=1)]
            sent = self.model.init_eff(run, sessions[0]) + self.WITHHELD_SLICE
            abort = (0, -1, "tap")
        elif wait == "window":
            sessions = [self.topup(run, 2, checkpoint=1)]
            sent, _ = self.init_split(run, sessions[0])
            abort = (0, 0, "tap")
        else:
            sessions = [self.topup(run, 2, checkpoint=1)]
            sent = self.model.init_eff(run, sessions[0]) // 2
            abort = (0, -1, "tap")
        self.with_goldens(run, sessions)
        plan = self.plan(0, run, sessions, configs[0], abort=abort)
        other = self.neighbour(configs[1])
        await self.enable_over_tap(configs, packet_cycles, label)

        # Program die 0 through the TAP and die 1 over APB
        writes = regs.global_writes(run, self.params) + regs.session_writes(sessions[0], 0,
                                                                            self.params)
        await self.bridge_write_all(writes, label)
        await self.program(1, other.run, other.sessions)
        self.progress(f"{label}: {len(writes)} registers of die 0 written through the TAP")

        # Start die 1 over APB and die 0 through the bridge, and use die 1's TAP meanwhile
        await self.start(other)
        self.schedule(other, stream.topup_words(self.model, other.run, other.sessions),
                      self.take_edges(other))
        other_kind = next(name for name in self.RESET_KINDS if name != kind)
        neighbour_tap = cocotb.start_soon(self.neighbour_tap(other_kind, label))
        earliest, latest = await self.bridge_start(plan, label)
        words = stream.topup_words(self.model, run, sessions)
        if wait == "load":
            self.schedule(plan, words[:sent])
        else:
            self.schedule(plan, words[:sent], self.take_edges(plan)[:sent])

        # Reset the TAP once die 0 waits for the word after the last one sent
        die = self.die(0)
        window = None
        if wait == "load":
            while len(self.test_pulses(die, 0, plan.start_edge)) < self.WITHHELD_SLICE:
                await Timer(16 * PERIOD_PS, unit="ps")
            await Timer(self.WAIT_CYCLES * PERIOD_PS, unit="ps")
        elif wait == "window":
            window = await self.window_of_run(plan, label)
            if window is None:
                return
            await self.place_tms_reset(window[0], label)
        else:
            await self.lead_in_wait(plan, sent, label)
        for index in range(2):
            self.expect(self.die(index).logs["cut_test_mode"].value_at(now()),
                        f"{label}: die {index} is not in test mode before the TAP reset")
        pending = await self.tap_reset(kind, label)

        # Die 0 stops as for an abort in a wait, and its node and stream registers stay
        await self.wait_idle(0, 4096)
        if wait == "load":
            self.check_pulses(plan, label, shift_pulses=self.WITHHELD_SLICE)
            self.check_exit(plan, label, pending)
        elif wait == "window":
            w0, q = window
            self.expect(w0 - 1 <= pending[0] and pending[1] <= q - 1, f"{label}: the abort is "
                        f"pending from {pending[0]} to {pending[1]}, not inside the window from "
                        f"{w0} to {q - 1}")
            self.check_pulses(plan, label, last_load=0, last_window=True)
            self.check_exit(plan, label, pending, q)
        else:
            self.check_pulses(plan, label, shift_pulses=0)
            self.check_exit(plan, label, pending)
        if wait == "lead-in":
            self.check_entry(plan, label, earliest, latest)
        else:
            self.check_start(plan, label, earliest, latest)
        self.check_quiet_channels(plan, label)
        await self.check_results(plan, label)
        await self.check_stream_status(plan, label, rx=sent, tx=0)
        await self.check_node(plan, label)
        status = await die.apb.read(regs.STATUS)
        kept = regs.STATUS_BUSY | regs.STATUS_TEST_MODE | regs.STATUS_FROM_TAP | regs.STATUS_RST_REQ
        self.expect(status & kept == regs.STATUS_FROM_TAP and (status >> 8) & 0xF == 0,
                    f"{label}: STATUS {status:#x} after the run, expected idle with bit 2")

        # The first bridge access after the reset finds every SIB closed and ends done
        value = await self.bridge_read(regs.STATUS, f"{label}, first bridge access")
        self.expect(value == status, f"{label}: STATUS through the bridge {value:#x}, over "
                    f"APB {status:#x}")
        node = await self.bridge_read(regs.STREAM_NODE, f"{label}, SIB 8 after the reset")
        self.expect(node == plan.config.node_word(), f"{label}: STREAM_NODE through SIB 8 "
                    f"{node:#x}, expected {plan.config.node_word():#x}")

        # Die 1 runs to its end as if nothing happened, its own TAP reset included
        await neighbour_tap
        await self.wait_idle(1, self.run_cycles(other.run, other.sessions, other.config))
        await self.check_neighbour(other, label)
        self.progress(f"{label}: die 0 aborted, die 1 ran its {other.sessions[0].patterns} "
                      f"patterns through a {other_kind} TAP reset of its own")

    async def lead_in_wait(self, plan, sent, label):
        """Wait until INIT word sent of the lead-in is overdue by WAIT_CYCLES, and check that
        die 0 has taken every word sent and has not pulsed."""
        die = self.die(plan.die)
        due = plan.start_edge + self.take_edges(plan)[sent] + self.WAIT_CYCLES
        while die.clock.edge < due:
            await Timer(4 * PERIOD_PS, unit="ps")
        taken = await die.apb.read(regs.STREAM_RX_COUNT)
        self.expect(taken == sent, f"{label}: STREAM_RX_COUNT {taken} at edge {die.clock.edge}, "
                    f"{sent} INIT words sent")
        pulses = [self.test_pulses(die, domain, plan.start_edge)
                  for domain in range(self.params["NUM_DOMAINS"])]
        self.expect(not any(pulses), f"{label}: shift pulses at {pulses} before the first "
                    "INIT step was complete")
        self.progress(f"{label}: {taken} of {self.model.init_eff(plan.run, plan.sessions[0])} "
                      f"INIT words taken, INIT word {sent} overdue at edge {die.clock.edge}")

    async def neighbour_tap(self, kind, label):
        """Capture IDCODE and BYPASS on die 1's TAP and read STATUS through its bridge while
        its run started over APB is busy, then reset the TAP, which the run must ignore."""
        agent = self.taps[1]
        tap, port = agent.driver, agent.port
        die = self.die(1)
        label = f"{label}, die 1's TAP"

        # IDCODE is the instruction after a TAP reset
        if tap.instruction != IDCODE:
            await tap.scan_ir(IDCODE)
        scan = await tap.scan_dr(tap.rng.getrandbits(IDCODE_LENGTH), IDCODE_LENGTH)
        self.expect(scan.captured == IDCODE_VALUE, f"{label}: IDCODE captured "
                    f"{scan.captured:#010x}, expected {IDCODE_VALUE:#010x}")

        # BYPASS by its own code and by a code that no instruction has
        unlisted = tap.rng.choice([code for code in range(16) if code not in (IDCODE, IJTAG,
                                                                              BYPASS)])
        for code in (BYPASS, unlisted):
            await tap.scan_ir(code)
            scan = await tap.scan_dr(tap.rng.getrandbits(1), 1)
            self.expect(scan.captured == 0, f"{label}: instruction {code:04b} captured "
                        f"{scan.captured} in a one-bit bypass register")

        # STATUS through the bridge shows a busy run that was not started from the TAP
        sib, offset = window_of(regs.STATUS)
        await port.open_sibs({sib})
        segment = await port.access(sib, Request(False, offset))
        busy = segment.data & regs.STATUS_BUSY and not segment.data & regs.STATUS_FROM_TAP
        self.expect(segment.status == STATUS_DONE and busy, f"{label}: bridge read of STATUS "
                    f"ended {segment.status_name} with {segment.data:#x}, expected done, busy "
                    "and not started from the TAP")

        # Reset the TAP in the middle of the run
        self.expect(die.logs["cut_test_mode"].value_at(now()), f"{label}: die 1 is not in "
                    f"test mode before its {kind} TAP reset")
        edge = die.clock.edge
        if kind == "trst_n":
            await tap.assert_trst()
            await tap.idle(4)
            await tap.release_trst()
        else:
            entered = await tap.reset_tms()
            self.expect(entered is not None, f"{label}: five TMS-high cycles did not reach "
                        "Test-Logic-Reset")

        # The reset gave back IDCODE and closed the SIBs
        scan = await tap.scan_dr(tap.rng.getrandbits(IDCODE_LENGTH), IDCODE_LENGTH)
        self.expect(scan.captured == IDCODE_VALUE, f"{label}: IDCODE captured "
                    f"{scan.captured:#010x} after the TAP reset")
        await port.scan()
        self.progress(f"{label}: IDCODE, BYPASS, instruction {unlisted:04b} and a bridge read "
                      f"of STATUS {segment.data:#x}, {kind} TAP reset at edge {edge}")

    async def window_of_run(self, plan, label):
        """(W0, Q) of window 0 of die 0's run. START through the bridge is known only to a
        few cycles, so the edges are taken from the first shift pulse."""
        die = self.die(plan.die)
        run_timeline = stream.StreamRunTimeline(plan.run, plan.sessions, self.params,
                                                plan.config)
        deadline = plan.start_edge + run_timeline.first_pulses()[0] + 64
        pulses = []
        while not pulses and die.clock.edge < deadline:
            await Timer(4 * PERIOD_PS, unit="ps")
            pulses = self.test_pulses(die, 0, plan.start_edge)
        if not self.expect(pulses, f"{label}: no shift pulse by edge {deadline}"):
            return None
        start = pulses[0] - run_timeline.first_pulses()[0]
        w0, q = self.window_edges(plan.run, plan.sessions[0], 0)
        self.progress(f"{label}: START at edge {start} from the first shift pulse, window 0 "
                      f"from {start + w0} to {start + q}")
        return start + w0, start + q

    async def place_tms_reset(self, w0, label):
        """Idle the TAP up to the rising tck edge from which five TMS-high cycles enter
        Test-Logic-Reset at the third rising edge, within one tck period after edge W0 - 3."""
        target = self.die(0).clock.nominal(w0 - 3)
        begin = target - 3 * TCK_PERIOD_PS
        self.expect(now() < begin, f"{label}: too late to place the TAP reset before W0 {w0}")
        await self.tap.idle_until(begin)

    async def tap_reset(self, kind, label):
        """Reset die 0's TAP and return the edges at which the abort may become pending."""
        die = self.die(0)
        if kind == "trst_n":
            ctrl = await die.apb.read(regs.STREAM_CTRL)
            edge = die.clock.edge
            await self.tap.assert_trst()
            await self.tap.idle(4)
            await self.tap.release_trst()

            # Read STREAM_CTRL in the first cycle after trst_n rises
            transfer = await die.apb.access(False, regs.STREAM_CTRL)
            self.expect(not transfer.pslverr and transfer.prdata == ctrl,
                        f"{label}: first access after trst_n gave STREAM_CTRL "
                        f"{transfer.prdata:#x} with PSLVERR {transfer.pslverr}, was {ctrl:#x}")
            pending = (edge + 2, edge + 4)
        else:
            entered = await self.tap.reset_tms()
            if not self.expect(entered is not None, f"{label}: five TMS-high cycles did not "
                               "reach Test-Logic-Reset"):
                return (0, 0)
            edge = die.clock.cycle_at(entered)
            pending = (edge + 2, edge + 4)
        self.progress(f"{label}: TAP reset at edge {edge}, abort pending from {pending[0]} to "
                      f"{pending[1]}")
        return pending

    def check_start(self, plan, label, earliest, latest):
        """The first shift pulse puts the START edge between the APB reads around it."""
        first = self.test_pulses(self.die(plan.die), 0, plan.start_edge - 64)[:1]
        offset = stream.StreamRunTimeline(plan.run, plan.sessions, self.params,
                                          plan.config).first_pulses()[0]
        if not self.expect(first, f"{label}: no shift pulse to place START by"):
            return
        start = first[0] - offset
        self.expect(earliest <= start <= latest, f"{label}: the first shift pulse at edge "
                    f"{first[0]} puts START at {start}, outside {earliest} to {latest}")

    def check_entry(self, plan, label, earliest, latest):
        """The last mission pulse of cut_clk, at the test entry edge T0, puts START between
        the APB reads around it, for a run that never reached its first shift pulse."""
        die = self.die(plan.die)
        since = plan.start_edge - 64
        entered = die.logs["cut_test_mode"].bit_rises(0, since)
        if not self.expect(entered, f"{label}: cut_test_mode never rose"):
            return
        mission = die.logs["cut_clk"].bit_rises(0, since, entered[0])
        if not self.expect(mission, f"{label}: no mission pulse before test mode"):
            return
        start = mission[-1] - stream.StreamRunTimeline(plan.run, plan.sessions, self.params,
                                                       plan.config).entry()
        self.expect(earliest <= start <= latest, f"{label}: the last mission pulse at edge "
                    f"{mission[-1]} puts START at {start}, outside {earliest} to {latest}")

    async def check_node(self, plan, label):
        apb = self.die(plan.die).apb
        for addr, expected in ((regs.STREAM_CTRL, plan.config.ctrl_word()),
                               (regs.STREAM_NODE, plan.config.node_word())):
            value = await apb.read(addr)
            self.expect(value == expected, f"{label}: {regs.STREAM_REGISTERS[addr].name} "
                        f"{value:#x} after the TAP reset, expected {expected:#x}")


@pyuvm.test(timeout_time=SIM_TIMEOUT_MS, timeout_unit="ms")
class StreamMemorySessionTest(StreamTest):
    """A memory test session on die 0 with a stuck cell, its channel source on the stream
    and both parts of its node enabled, beside a top-up run on die 1. Words that the tester
    puts into die 0's in part meanwhile must not be taken."""

    STRAY_WORDS = 8
    PATTERNS = 24

    plant = MbistTest.plant
    mem_session = MbistTest.mem_session
    compare_ops = MbistTest.compare_ops
    compare_chain = MbistTest.compare_chain

    def build_phase(self):
        super().build_phase()
        self.memories = self.one_build("the memories").build.memories
        self.ports = DieMemoryPorts(self.memories, 0)
        self.buses = [DieBusMonitor(f"mbist_bus{index}", self) for index in range(2)]
        collars = [Collar(CollarConfig(m.addr_width, m.data_width, m.col_mux, m.read_latency,
                                       m.spare_rows, m.spare_cols)) for m in self.memories]
        self.mbist = MbistModel(self.params, collars)
        self.model = LbistModel({**self.params, **self.cut_model.model_params()},
                                mbist=self.mbist)

    def check_phase(self):
        for index, bus in enumerate(self.buses):
            for message in bus.errors:
                self.fail(f"die {index} bus: {message}")
        super().check_phase()

    @property
    def num_mems(self):
        return len(self.memories)

    async def scenario(self):
        label = "memory session beside a top-up"
        memory = self.memories[0]
        await self.plant(0, [stuck(memory.rows // 3, memory.data_width - 2, 1)])

        # Follow the command bus and the memory select of both dies
        selects = []
        for index, bus in enumerate(self.buses):
            die = self.die(index)
            bus.start(die)
            selects.append(EdgeLog(getattr(cocotb.top, f"u_die{index}").mbist_mem_sel,
                                   die.clock))
            cocotb.start_soon(selects[-1].watch())

        # Die 0's in and out parts come first, die 1's in part after them
        part = self.channels + 1
        packet_cycles = -(-3 * part // self.width)
        configs = [both_parts(0, packet_cycles), receive_only(2 * part, packet_cycles)]
        session = self.mem_session(TEST, 1, MATS_PLUS)
        run = Globals(sessions=1, timeout=0xFFFF)
        plan = self.plan(0, run, [session], configs[0])
        other_run = Globals(sessions=1, seeds=self.seeds(), div_sel=1, timeout=0xFFFF)
        other_sessions = [self.topup(other_run, self.PATTERNS, checkpoint=6)]
        self.with_goldens(other_run, other_sessions)
        other = self.plan(1, other_run, other_sessions, configs[1])
        self.expect(plan.result.error_code == 0 and plan.result.records[0].fail,
                    f"{label}: the model gives code {plan.result.error_code} and no failing "
                    "memory session")
        monitors = await self.enable_stream(configs, packet_cycles)
        await self.program(0, run, [session])
        await self.program(1, other_run, other_sessions)

        # Start both dies, then put stray words into die 0's in part during its session
        counts = [self.ports.counts(index) for index in range(self.num_mems)]
        await Combine(cocotb.start_soon(self.start(plan)), cocotb.start_soon(self.start(other)))
        self.schedule(other, stream.topup_words(self.model, other_run, other_sessions),
                      self.take_edges(other))
        die = self.die(0)
        e0 = await self.wait_change(die, "cut_se", plan.start_edge, rising=False)
        field = stream.Field.of(plan.config, self.channels)
        first = self.env.next_packet()
        stray = [self.rng.getrandbits(self.channels) for _ in range(self.STRAY_WORDS)]
        self.env.bus.builder.put_schedule(field, range(first, first + len(stray)), stray)
        timing = self.mbist.timing(session)
        limit = stream.STREAM_RUN_TIMING["entry"](self.params["NUM_SESSIONS"]) \
            + stream.STREAM_RUN_TIMING["lead_in_start"] + timing.end_edge + 400
        await self.wait_idle(0, limit)
        await self.wait_idle(1, self.run_cycles(other_run, other_sessions, other.config))
        await Timer(TX_DRAIN_PACKETS * packet_cycles * PERIOD_PS, unit="ps")

        # Die 0 follows the memory session timeline from its fixed test entry
        self.check_memory_edges(plan, label, session, e0)
        self.check_bus(plan, label, session, e0, counts, selects)
        await self.check_results(plan, label)
        await self.check_window(plan, label)
        status = await die.apb.read(regs.STATUS)
        self.expect(not status & (regs.STATUS_BUSY | regs.STATUS_FROM_TAP), f"{label}: STATUS "
                    f"{status:#x} after a run started over APB")

        # No word was taken or put, and the out part stayed empty
        await self.check_stream_status(plan, label, rx=0, tx=0)
        self.expect(not monitors[0].errors and not monitors[0].words, f"{label}: die 0's out "
                    f"part carried {len(monitors[0].words)} words, {monitors[0].errors[:2]}")
        self.check_quiet_channels(plan, label)

        # Die 1's top-up is unaffected
        await self.check_neighbour(other, label)
        self.progress(f"{label}: memory session and top-up checked, none of {len(stray)} "
                      "stray words taken")

    def check_memory_edges(self, plan, label, session, e0):
        """cut_se falls at LS = T0 + 7 and rises at the session's end, the run domains pulse at
        every edge between, and rst_req rises after the stop at Z + 1."""
        die = self.die(plan.die)
        timing = self.mbist.timing(session)
        start = plan.start_edge
        expected_e0 = start + stream.STREAM_RUN_TIMING["entry"](self.params["NUM_SESSIONS"]) \
            + stream.STREAM_RUN_TIMING["lead_in_start"]
        self.expect(e0 == expected_e0, f"{label}: cut_se fell at edge {e0}, the stream run "
                    f"timing gives {expected_e0} (START at {start})")
        end = e0 + timing.end_edge
        rises = die.logs["cut_se"].bit_rises(0, e0 + 1)
        self.expect(rises[:1] == [end + 2], f"{label}: cut_se rose at edge {rises[:1]}, "
                    f"expected {end + 2}")
        requests = die.logs["rst_req"].bit_rises(0, start)
        self.expect(requests[:1] == [end + 5], f"{label}: rst_req rose at edge {requests[:1]}, "
                    f"expected {end + 5} (stop at Z + 1 = {end + 4})")
        pulses = memory_pulse_edges(self.mbist, session, e0, self.params["NUM_DOMAINS"])
        for domain, expected in pulses.items():
            observed = die.logs["cut_clk"].bit_rises(domain, e0 + 1, end)
            self.expect(observed == expected, f"{label}: cut_clk[{domain}] pulsed "
                        f"{len(observed)} times from {observed[:1]}, expected {len(expected)} "
                        f"from {expected[:1]}")

    def check_bus(self, plan, label, session, e0, counts, selects):
        """Every operation and chain bit on die 0's command bus against the model, from bus
        cycle 0 at E0 + MBIST_PIPE + 2, the reads and writes that reach each memory, and
        mbist_mem_sel. Die 1's bus carries no operation and selects no memory."""
        cycles = self.mbist.bus_cycles(session)
        positions = np.flatnonzero(cycles["op"] != 0)
        observed = self.buses[0].since(plan.start_edge)
        first = e0 + self.params["MBIST_PIPE"] + 2
        if not self.expect(len(observed) == len(positions), f"{label}: {len(observed)} bus "
                           f"operations, the model gives {len(positions)}"):
            return
        self.expect(observed[0].edge == first + int(positions[0]), f"{label}: the first "
                    f"operation is after edge {observed[0].edge}, the model puts it after "
                    f"{first + int(positions[0])} (E0 at {e0})")
        self.compare_ops(label, observed, cycles, positions)

        # Chain bits against the words of the model's result chain
        outcome = plan.result.sessions[0].trace
        shifts = int(np.count_nonzero(cycles["op"] == SHIFT))
        chain = self.buses[0].chain_since(plan.start_edge)
        self.expect(len(chain) == shifts, f"{label}: {len(chain)} chain bits, the model "
                    f"gives {shifts}")
        self.compare_chain(label, "mbist_chain_so", [bit for _, bit in chain], outcome.received)
        self.compare_chain(label, "mbist_chain_si", [bit for bit, _ in chain], outcome.sent)

        # Reads and writes that reached each selected memory
        for memory in range(self.num_mems):
            expected = [0, 0]
            if (session.mem_set >> memory) & 1:
                inside = cycles["addr"] < self.memories[memory].depth
                expected = [int(np.count_nonzero((cycles["op"] == op) & inside))
                            for op in (READ, WRITE)]
            now_counts = self.ports.counts(memory)
            delta = [now_counts[0] - counts[memory][0], now_counts[1] - counts[memory][1]]
            self.expect(delta == expected, f"{label}: memory {memory} took {delta[0]} reads and "
                        f"{delta[1]} writes, the model gives {expected}")

        # mbist_mem_sel holds the session's set up to the end edge and clears at the next
        die = self.die(plan.die)
        end = e0 + self.mbist.timing(session).end_edge
        held = selects[0].value_at(die.clock.edge_time(end))
        cleared = selects[0].value_at(die.clock.edge_time(end + 1))
        self.expect(held == session.mem_set and cleared == 0, f"{label}: mbist_mem_sel "
                    f"{held:#x} after edge {end} and {cleared:#x} after edge {end + 1}, "
                    f"expected {session.mem_set:#x} and 0")

        # The top-up die keeps its bus idle
        other = self.buses[1]
        self.expect(not other.ops and not selects[1].high_since(0), f"{label}: die 1's bus "
                    f"carried {len(other.ops)} operations, first {other.ops[:1]}, and "
                    f"mbist_mem_sel changed to {selects[1].high_since(0)[:1]}")
        self.progress(f"{label}: {len(observed)} bus operations and {len(chain)} chain bits "
                      f"compared with the model, die 1's bus followed for {other.cycles} cycles")

    async def check_window(self, plan, label):
        apb = self.die(plan.die).apb
        expected = plan.result.windows[0]
        for word in range(regs.MEM_WINDOW_WORDS):
            value = await apb.read(regs.mem_window_address(0, 4 * word))
            self.expect(value == expected[word], f"{label}: {regs.MEM_WINDOW_NAMES[word]} "
                        f"{value:#x}, expected {expected[word]:#x}")
        self.progress(f"{label}: MEM_STATUS {expected[0]:#x}, window equal to the model")
