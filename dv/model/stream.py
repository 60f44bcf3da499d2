# Packetized streaming scan

from dataclasses import dataclass
from typing import Callable, Dict, List, Optional

import numpy as np

from . import config_check, timeline
from .lbist_model import RunResult
from .regs import (ABORT_STREAM_ERROR, MODE_MEMORY, MODE_RERUN, MODE_TOPUP,
                   STICKY_CONFIG_ERROR, STICKY_STREAM_ERROR, ResultRecord, as_globals,
                   as_session)

NODE_DELAY = 2
RX_DEPTH = 32
TX_DEPTH = 8
FIRST_WORD_CYCLES = 32
AHEAD_WORDS = 24
MARGIN_CYCLES = 8
MAX_HELD_WORDS = 28
LEAD_PACKETS = 32
ENTRY_UNIT = 64


class StreamTimingIncomplete(RuntimeError):
    """The specification gives no exact edge for a part of the run that the tester needs."""


# Stream run edges
# Every edge of a stream run that the tester needs, as the "Stream run timing" table of the
# interface specification gives it, in clk cycles
STREAM_RUN_TIMING = {
    # test entry T0 after S
    "entry": lambda num_sessions: ENTRY_UNIT * (num_sessions + 1),
    # lead-in start LS after T0, or after the end Z of the session before
    "lead_in_start": 7,
    # fast-forward of a re-run in front of its lead-in, from its ring steps q * L
    "fast_forward": lambda steps, reseed: 25 + steps + (24 if reseed else 0),
    # shift pulse 0 of load 0 after LS in pin mode
    "first_pulse": lambda div, window: div + div // 2 + window + 1,
    # lead-in extension of a top-up session
    "topup_extension": lambda packet_cycles: LEAD_PACKETS * packet_cycles,
    # end Z after the last shift pulse E of a logic session
    "end": lambda div: div + 5,
    # stop of the exit handshake after Z of the last session
    "stop": 1,
}


# Packet layout


def bit_place(bit, width):
    """(packet cycle, lane) of a packet bit."""
    return divmod(bit, width)


@dataclass(frozen=True)
class Field:
    """Bit positions of one node's parts in a packet."""

    channels: int
    in_start: Optional[int]
    out_start: Optional[int]

    @classmethod
    def of(cls, stream, channels):
        in_start = stream.offset if stream.receive else None
        out_start = None
        if stream.transmit:
            out_start = stream.offset + channels + 1 if stream.receive else stream.offset
        return cls(channels, in_start, out_start)

    @property
    def in_last(self):
        return self.in_start + self.channels

    @property
    def out_last(self):
        return self.out_start + self.channels

    @property
    def end(self):
        """One past the field's last bit."""
        ends = [start + self.channels + 1 for start in (self.in_start, self.out_start)
                if start is not None]
        return max(ends, default=0)


def place_part(packet, start, word, channels):
    """Packet bits with a part at start: the valid bit, then channel 0 to channels - 1."""
    part = 1 | (word & ((1 << channels) - 1)) << 1
    mask = (1 << (channels + 1)) - 1
    return (packet & ~(mask << start)) | part << start


def read_part(packet, start, channels):
    """(valid, word) of the part at start."""
    part = packet >> start
    return part & 1, (part >> 1) & ((1 << channels) - 1)


@dataclass(frozen=True)
class PacketFormat:
    width: int
    packet_cycles: int

    @property
    def bits(self):
        return self.width * self.packet_cycles

    def cycles(self, packet):
        """Lane words of a packet's bus cycles, cycle 0 first."""
        mask = (1 << self.width) - 1
        return [(packet >> (self.width * cycle)) & mask for cycle in range(self.packet_cycles)]

    def packet(self, cycles):
        value = 0
        for index, lanes in enumerate(cycles):
            value |= lanes << (self.width * index)
        return value

    def packet_and_cycle(self, bus_cycle):
        """(packet, cycle in packet) of a bus cycle counted from cycle 0 of packet 0."""
        return divmod(bus_cycle, self.packet_cycles)

    def write_cycle(self, field, packet):
        """Bus cycle, counted from the one that carries cycle 0 of packet 0, of the edge at
        which the node writes the in part of a packet into its receive FIFO."""
        return packet * self.packet_cycles + field.in_last // self.width + 1


class PacketBuilder:
    """Bus cycles that the tester sends: every die's words in their packets' in parts."""

    def __init__(self, packet_format):
        self.format = packet_format
        self.packets: Dict[int, int] = {}

    def put(self, packet, field, word):
        if field.in_start is None:
            raise ValueError("the node has no in part")
        current = self.packets.get(packet, 0)
        if read_part(current, field.in_start, field.channels)[0]:
            raise ValueError(f"packet {packet} already carries a word at bit {field.in_start}")
        self.packets[packet] = place_part(current, field.in_start, word, field.channels)

    def put_schedule(self, field, packets, words):
        for packet, word in zip(packets, words):
            self.put(packet, field, word)

    def lanes(self, bus_cycle):
        """Lane word of one bus cycle counted from cycle 0 of packet 0."""
        packet, cycle = self.format.packet_and_cycle(bus_cycle)
        value = self.packets.get(packet, 0)
        return (value >> (self.format.width * cycle)) & ((1 << self.format.width) - 1)


class OutPartMonitor:
    """Collects the out parts of one die from the captured bus, in order."""

    def __init__(self, packet_format, field):
        self.format = packet_format
        self.field = field
        self.words: List[int] = []
        self.packets: List[int] = []
        self.errors: List[str] = []

    def take(self, packet_index, packet):
        valid, word = read_part(packet, self.field.out_start, self.field.channels)
        if valid:
            self.words.append(word)
            self.packets.append(packet_index)
        elif word:
            self.errors.append(f"packet {packet_index}: out part without its valid bit "
                               f"carries {word:#x}")


class PacketAssembler:
    """Turns captured bus cycles back into packets and hands them to monitors."""

    def __init__(self, packet_format, monitors):
        self.format = packet_format
        self.monitors = monitors
        self.cycles: List[int] = []
        self.index = 0

    def push(self, lanes):
        self.cycles.append(lanes)
        if len(self.cycles) == self.format.packet_cycles:
            packet = self.format.packet(self.cycles)
            for monitor in self.monitors:
                monitor.take(self.index, packet)
            self.cycles = []
            self.index += 1


# Words that the tester sends and expects


def topup_sessions(run, sessions):
    g = as_globals(run)
    return [index for index in range(g.sessions) if as_session(sessions[index]).mode == MODE_TOPUP]


def topup_words(model, run, sessions):
    """Every word that the run takes, in order: the channel words of pin mode, one list per
    load with the INIT words first, over every load of every top-up session."""
    words = []
    for index in topup_sessions(run, sessions):
        session = as_session(sessions[index])
        for load in range(session.patterns + 1):
            words += model.channel_words(run, session, load)
    return words


def raw_words(trace, channels):
    """Transmit words of a re-run trace: stream bit t of every group as one word."""
    streams = np.asarray(trace.raw_streams)
    if (streams > 1).any():
        raise ValueError("a raw stream carries X, which a word on the bus cannot hold")
    words = []
    for pattern in range(streams.shape[0]):
        for bit in range(streams.shape[2]):
            words.append(sum(int(streams[pattern, group, bit]) << group
                             for group in range(channels)))
    return words


# Stream run timeline


@dataclass
class SessionEdges:
    """Edges of one session of a stream run, counted from S."""

    lead_in: int
    first_pulse: int
    last_pulse: int
    end: int
    fast_forward: int = 0


class StreamRunTimeline:
    """Edges of a stream run counted from the start of the run, the edge after START."""

    def __init__(self, run, sessions, params, stream):
        self.run = as_globals(run)
        self.sessions = [as_session(s) for s in sessions]
        self.params = params
        self.stream = stream

    def entry(self):
        return STREAM_RUN_TIMING["entry"](self.params["NUM_SESSIONS"])

    def load_timeline(self, index):
        session = self.sessions[index]
        if session.mode == MODE_RERUN:
            target = config_check.target_session(self.sessions, session.diag_session)
            return timeline.RerunTimeline.for_rerun(self.run, target, self.params)
        return timeline.LoadTimeline.for_session(self.run, session, self.params)

    def session_edges(self):
        """SessionEdges of every session of the run, in order."""
        edges = []
        length = self.params["MAX_CHAIN_LEN"]
        previous_end = self.entry()

        # A run of one domain isolates it two edges before its gate closes
        if self.run.one_domain:
            previous_end += timeline.SETTLE_CYCLES
        for index in range(self.run.sessions):
            session = self.sessions[index]
            if session.mode == MODE_MEMORY:
                raise StreamTimingIncomplete(
                    f"session {index} is a memory session, whose end edge the model does not give")
            session_timeline = self.load_timeline(index)
            lead_in = previous_end + STREAM_RUN_TIMING["lead_in_start"]
            fast_forward = 0
            if session.mode == MODE_RERUN:
                target = config_check.target_session(self.sessions, session.diag_session)
                first, end = config_check.rerun_patterns(target, session.diag_interval)
                steps = timeline.fast_forward_steps(target, first, length)
                fast_forward = STREAM_RUN_TIMING["fast_forward"](steps, target.reseed)
                lead_in += fast_forward
            first_pulse = lead_in + STREAM_RUN_TIMING["first_pulse"](session_timeline.div,
                                                                     session_timeline.window)
            if session.mode == MODE_TOPUP:
                first_pulse += STREAM_RUN_TIMING["topup_extension"](self.stream.packet_cycles)
            if session.mode == MODE_RERUN:
                last = first_pulse + (end - first - 1) * session_timeline.period \
                    + session_timeline.raw_pulse(session_timeline.raw_length - 1)
            else:
                last = first_pulse + session.patterns * session_timeline.period \
                    + session_timeline.shift_pulse(session_timeline.length - 1)
            previous_end = last + STREAM_RUN_TIMING["end"](session_timeline.div)
            edges.append(SessionEdges(lead_in, first_pulse, last, previous_end, fast_forward))
        return edges

    def first_pulses(self):
        """P(0) of load 0 of every session of the run."""
        return [edges.first_pulse for edges in self.session_edges()]

    def stop(self):
        """Stop edge of the exit handshake after the last session."""
        return self.session_edges()[-1].end + STREAM_RUN_TIMING["stop"]

    def take_edges(self):
        """T_k of every word of the run's top-up sessions, in order."""
        edges = []
        starts = self.first_pulses()
        for index in topup_sessions(self.run, self.sessions):
            session_timeline = self.load_timeline(index)
            offsets = session_timeline.channel_edges()
            for load in range(self.sessions[index].patterns + 1):
                origin = starts[index] + load * session_timeline.period
                edges += [origin + offset for offset in offsets]
        return edges


# Tester schedule


def tester_schedule(take_edges, write_edge: Callable[[int], int], first_packet=0, count=None,
                    held=None):
    """Packet of every word: the first packet after the previous word's whose write edge
    w (clk cycles from the start of the run) has w >= 32 and w >= T_(k-24) + 8. held maps a word to the first
    packet that may carry it, for a tester that makes the block wait."""
    count = len(take_edges) if count is None else count
    held = held or {}
    packets = []
    packet = first_packet
    for k in range(count):
        packet = max(packet, held.get(k, packet))
        while True:
            written = write_edge(packet)
            ahead_ok = k < AHEAD_WORDS or written >= take_edges[k - AHEAD_WORDS] + MARGIN_CYCLES
            if written >= FIRST_WORD_CYCLES and ahead_ok:
                break
            packet += 1
        packets.append(packet)
        packet += 1
    return packets


def early_schedule(count, write_edge, first_packet=0):
    """Packets for at most MAX_HELD_WORDS words sent as early as the schedule allows, for a
    run that is to wait once they are used up."""
    if count > MAX_HELD_WORDS:
        raise ValueError(f"{count} words do not fit the receive FIFO's margin of {MAX_HELD_WORDS}")
    return tester_schedule([0] * count, write_edge, first_packet, count)


@dataclass
class ScheduleMargins:
    late: List[int]
    most_held: int

    @property
    def ok(self):
        return not self.late and self.most_held <= MAX_HELD_WORDS


def schedule_margins(take_edges, write_edges):
    """Words written later than T_k - 8, and the most words held at once."""
    late = [k for k, (take, write) in enumerate(zip(take_edges, write_edges))
            if write > take - MARGIN_CYCLES]
    events = sorted([(write, 1) for write in write_edges] + [(take, -1) for take in take_edges],
                    key=lambda event: (event[0], event[1]))
    held = most = 0
    for _, change in events:
        held += change
        most = max(most, held)
    return ScheduleMargins(late, most)


# Run outcome


def stream_check(model, run, sessions, stream):
    return config_check.check(run, sessions, model.params, model.modes, stream)


def stream_run(model, run, sessions, cut, stream, abort=None, prior=None, overrun=False,
               keep_trace=True):
    """RunResult of a run with the block's stream configuration.

    abort is (session, last_load, source) as for LbistModel.run, where source may also be
    "stream" for an overrun. overrun says that the node's overrun flag rose during the run,
    which sets STICKY bit 7 in pin mode too.
    """
    code, index = stream_check(model, run, sessions, stream)
    if code:
        result = RunResult(sticky=(prior.sticky if prior else 0) | STICKY_CONFIG_ERROR,
                           error_code=code, error_session=index)
        result.records = list(prior.records) if prior else [
            ResultRecord() for _ in range(model.params["NUM_SESSIONS"])]
        return result
    stream_error = abort is not None and abort[2] == "stream"
    if stream_error:
        abort = (abort[0], abort[1], "key")
    result = model.run(run, sessions, cut, abort=abort, keep_trace=keep_trace, prior=prior)
    if stream_error:
        result.abort_source = ABORT_STREAM_ERROR
    if stream_error or overrun:
        result.sticky |= STICKY_STREAM_ERROR
    return result
