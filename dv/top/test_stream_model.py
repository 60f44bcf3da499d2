# Streaming scan model checks

import random

import pytest

from dv.model import config_check, regs, stream, timeline
from dv.model.adapters import SweepCutAdapter
from dv.model.cut_sim import SweepCutModel
from dv.model.lbist_model import LbistModel
from dv.model.regs import Globals, Session, StreamConfig
from dv.top.builds import BUILDS, STREAM_BUILDS

# The stream bench runs the small build at 32 lanes, and these cases use its own 8
SMALL = dict(STREAM_BUILDS["stream_small"].dies[0].params(), SSN_WIDTH=8)
FOUR_SLOTS = dict(pulse_count=[2] * 8, pulse_start=[2 * (d % 2) for d in range(8)])


def progress(message):
    print(f"[test_stream_model] {message}", flush=True)


def topup(patterns=2, init=0, **fields):
    return Session(mode=regs.MODE_TOPUP, domains=0b11, patterns=patterns, init=init,
                   **FOUR_SLOTS, **fields)


def rerun():
    return Session(mode=regs.MODE_RERUN, diag_session=1, diag_interval=0)


def bist():
    return Session(domains=0b11, patterns=4, checkpoint=2, reseed=2, **FOUR_SLOTS)


def receive(packet_cycles=1, offset=0, **fields):
    values = dict(source=1, node_enable=1, receive=1, packet_cycles=packet_cycles, offset=offset)
    values.update(fields)
    return StreamConfig(**values)


def test_field_layout():
    # In part first, then the out part, each a valid bit and the channels
    both = stream.Field.of(StreamConfig(receive=1, transmit=1, offset=5), 4)
    assert (both.in_start, both.in_last, both.out_start, both.out_last, both.end) == \
        (5, 9, 10, 14, 15)
    out = stream.Field.of(StreamConfig(transmit=1, offset=7), 2)
    assert (out.in_start, out.out_start, out.end) == (None, 7, 10)

    # Bit b on lane b mod W in cycle b div W
    assert stream.bit_place(13, 8) == (1, 5)
    assert stream.bit_place(255, 1) == (255, 0)
    assert stream.bit_place(40, 32) == (1, 8)

    # Cycles and packets round trip at every width
    rng = random.Random(3)
    for width, packet_cycles in ((1, 256), (8, 3), (32, 2)):
        packet_format = stream.PacketFormat(width, packet_cycles)
        value = rng.getrandbits(packet_format.bits)
        cycles = packet_format.cycles(value)
        assert len(cycles) == packet_cycles and packet_format.packet(cycles) == value
        for bit in range(0, packet_format.bits, 7):
            cycle, lane = stream.bit_place(bit, width)
            assert (cycles[cycle] >> lane) & 1 == (value >> bit) & 1
    packet = stream.place_part(0, 29, 0b1011, 4)
    assert packet == (0b10111 << 29) and stream.read_part(packet, 29, 4) == (1, 0b1011)
    progress("field positions, lanes and cycles at 1, 8 and 32 lanes")


def test_write_cycle():
    # An in part whose last bit is on lane 2 of cycle 1 is written one cycle later
    packet_format = stream.PacketFormat(8, 2)
    field = stream.Field.of(StreamConfig(receive=1, offset=7), 3)
    assert field.in_last == 10
    assert packet_format.write_cycle(field, 0) == 2
    assert packet_format.write_cycle(field, 5) == 12


def test_packets_through_the_monitor():
    """Words built into in parts and out parts found again by their valid bits."""
    rng = random.Random(5)
    channels, width = 4, 8
    packet_format = stream.PacketFormat(width, 2)
    rx = stream.Field.of(StreamConfig(receive=1, offset=3), channels)
    tx = stream.Field.of(StreamConfig(transmit=1, offset=9), channels)
    builder = stream.PacketBuilder(packet_format)
    words = [rng.getrandbits(channels) for _ in range(20)]
    packets = sorted(rng.sample(range(60), 20))
    builder.put_schedule(rx, packets, words)
    with pytest.raises(ValueError):
        builder.put(packets[0], rx, 1)

    # The bus as a node with its out part at bit 9 would return it
    out_words = [rng.getrandbits(channels) for _ in range(10)]
    monitor = stream.OutPartMonitor(packet_format, tx)
    received = stream.OutPartMonitor(packet_format, stream.Field(channels, None, rx.in_start))
    assembler = stream.PacketAssembler(packet_format, [monitor, received])
    for packet in range(60):
        value = builder.packets.get(packet, 0)
        if packet % 3 == 0 and packet // 3 < len(out_words):
            value = stream.place_part(value, tx.out_start, out_words[packet // 3], channels)
        for lanes in packet_format.cycles(value):
            assembler.push(lanes)
    assert monitor.words == out_words
    assert received.words == words and received.packets == packets


def test_stream_codes():
    p = SMALL
    run = Globals(sessions=2, div_sel=0, timeout=4)
    sessions = [topup(), topup()]
    ok = receive()
    assert config_check.check(run, sessions, p, stream=ok) == (0, 0)

    # Global codes 19 to 21 in order, after code 4
    assert config_check.check(Globals(sessions=2, timeout=0), sessions, p, stream=ok) == (19, 0)
    overrun = receive(overrun=1)
    assert config_check.check(Globals(sessions=2, timeout=0), sessions, p, stream=overrun)[0] == 19
    assert config_check.check(run, sessions, p, stream=overrun) == (20, 0)
    past = receive(offset=6)
    assert config_check.check(run, sessions, p, stream=past) == (21, 0)
    assert config_check.check(run, sessions, p, stream=receive(offset=5)) == (0, 0)
    assert config_check.check(Globals(sessions=2, se_post=0, timeout=0), sessions, p,
                              stream=past) == (4, 0)
    off_past = receive(offset=6, node_enable=0)
    assert config_check.check(run, sessions, p, stream=off_past) == (22, 0)

    # Session codes 22 to 24 after the session's own codes
    assert config_check.check(run, [topup(), topup(init=70)], p, stream=ok) == (12, 1)
    no_rx = StreamConfig(source=1, node_enable=1, transmit=1)
    assert config_check.check(run, [topup(init=70), topup()], p, stream=no_rx) == (12, 0)
    assert config_check.check(run, sessions, p, stream=no_rx) == (22, 0)
    assert config_check.check(run, [bist(), topup()], p, stream=no_rx) == (22, 1)
    assert config_check.check(Globals(sessions=1, timeout=4, seeds=[1]), [rerun(), bist()], p,
                              stream=ok) == (23, 0)
    assert config_check.check(Globals(sessions=1, timeout=4, seeds=[1]), [rerun(), bist()], p,
                              stream=no_rx) == (0, 0)
    assert config_check.check(run, sessions, p, stream=receive(packet_cycles=3)) == (24, 0)
    assert config_check.check(run, [topup(), topup(init=17)], p, stream=ok) == (24, 1)
    assert config_check.check(run, [topup(), topup(init=16)], p, stream=ok) == (0, 0)

    # Pin mode checks none of them
    pin = StreamConfig(source=0, node_enable=0, overrun=1)
    assert config_check.check(Globals(sessions=2, timeout=0), sessions, p, stream=pin) == (0, 0)
    progress("codes 19 to 24 alone, in order and against their neighbours")


def test_bandwidth_rule():
    """The statements of the specification about 8 lanes on a large and a small die."""
    large = BUILDS["large"].params()
    small = BUILDS["small"].params()
    assert large["NUM_CHANNELS"] == 16 and small["NUM_CHANNELS"] == 2
    packet_cycles = -(-(large["NUM_CHANNELS"] + 1 + small["NUM_CHANNELS"] + 1) // 8)
    assert packet_cycles == 3
    for params in (large, small):
        params = dict(params, SSN_WIDTH=8)
        config = receive(packet_cycles=packet_cycles)
        for div_sel, accepted in ((0, False), (1, True), (2, True)):
            run = Globals(sessions=1, div_sel=div_sel, timeout=1)
            code, _ = config_check.check(run, [topup()], params, stream=config)
            assert (code == 0) == accepted, f"DIV {run.div}: code {code}"

    # DIV 2 on the large die: 3 cycles for its in part at 8 lanes, 2 at 9 lanes
    large8 = dict(large, SSN_WIDTH=8)
    run = Globals(sessions=1, div_sel=0, timeout=1)
    assert config_check.check(run, [topup()], large8, stream=receive(packet_cycles=2))[0] == 21
    assert config_check.check(run, [topup()], large8, stream=receive(packet_cycles=3))[0] == 24
    large9 = dict(large, SSN_WIDTH=9)
    assert config_check.field_fits(receive(packet_cycles=2), large9)
    progress("8 lanes at 3 cycles: large and small dies at DIV 4 and 8, not DIV 2")


def test_bandwidth_boundary():
    """Hand-worked edge of the pattern-period clause: at DIV 4 with 3-cycle packets, L 16 and
    a window of max(7, INIT) cycles, 3 * (18 + INIT) <= 64 + WN holds up to INIT 5."""
    run = Globals(sessions=1, div_sel=1, timeout=1)
    config = receive(packet_cycles=3)
    assert SMALL["MAX_CHAIN_LEN"] == 16
    assert config_check.check(run, [topup(init=5)], SMALL, stream=config) == (0, 0)
    assert config_check.check(run, [topup(init=6)], SMALL, stream=config) == (24, 0)

    # Packets longer than DIV are refused even with a period to spare: at DIV 2 a window of
    # 15 + 16 + 15 cycles gives 78 cycles for 3 * 19
    long_window = Globals(sessions=1, div_sel=0, se_pre=15, se_post=15, timeout=1)
    session = Session(mode=regs.MODE_TOPUP, domains=0b11, patterns=2, init=1,
                      pulse_count=[16] * 8, pulse_start=[0] * 8)
    assert config_check.check(long_window, [session], SMALL,
                              stream=receive(packet_cycles=3)) == (24, 0)
    assert config_check.check(long_window, [session], SMALL,
                              stream=receive(packet_cycles=2)) == (0, 0)
    progress("bandwidth rule at its boundary, INIT 5 accepted and 6 refused")


def test_stream_run_timing():
    """Edges of the Stream run timing table for top-up, BIST and re-run sessions."""
    params = SMALL
    config = receive(packet_cycles=1)
    length = params["MAX_CHAIN_LEN"]
    entry = stream.ENTRY_UNIT * (params["NUM_SESSIONS"] + 1)
    for div_sel in (0, 1, 2):
        run = Globals(sessions=2, div_sel=div_sel, timeout=1)
        sessions = [bist(), topup(patterns=3)]
        run_timeline = stream.StreamRunTimeline(run, sessions, params, config)
        first, second = run_timeline.session_edges()
        bist_timeline = timeline.LoadTimeline.for_session(run, sessions[0], params)
        topup_timeline = timeline.LoadTimeline.for_session(run, sessions[1], params)
        div, half = run.div, run.div // 2
        assert first.lead_in == entry + 7
        assert first.first_pulse == first.lead_in + div + half + bist_timeline.window + 1
        assert first.last_pulse == first.first_pulse + 4 * bist_timeline.period + (length - 1) * div
        assert first.end == first.last_pulse + div + 5
        assert second.lead_in == first.end + 7
        assert second.first_pulse == second.lead_in + div + half + topup_timeline.window + 1 + 32

        # The first INIT edge of the table is the first word of the pattern timeline
        init = timeline.init_eff(0, params["PRPG_WIDTH"], params["NUM_CHANNELS"], div)
        take = run_timeline.take_edges()
        assert take[0] == second.lead_in + div + topup_timeline.window - init + 32
        assert len(take) == 4 * (init + length)
        assert take[init] == second.first_pulse - half
        assert run_timeline.stop() == second.end + 1

    # A re-run adds its fast-forward in front of its lead-in
    run = Globals(sessions=1, div_sel=1, timeout=1)
    target = bist()
    later = Session(mode=regs.MODE_RERUN, diag_session=1, diag_interval=1)
    rerun_timeline = stream.StreamRunTimeline(run, [later, target], params,
                                              StreamConfig(source=1, node_enable=1, transmit=1))
    edges = rerun_timeline.session_edges()[0]
    steps = (2 % target.reseed) * length
    assert edges.fast_forward == 25 + steps + 24
    assert edges.lead_in == entry + 7 + edges.fast_forward
    raw = timeline.raw_unload_length(params)
    window = timeline.LoadTimeline.for_session(run, target, params).window
    period = length * 4 + window + raw * 4
    assert edges.last_pulse == edges.first_pulse + period + length * 4 + window + (raw - 1) * 4
    progress("stream run edges at DIV 2, 4 and 8, and a re-run's fast-forward")


@pytest.mark.parametrize("div_sel", [0, 1, 2])
def test_schedule_margins(div_sel):
    """The tester schedule keeps every word 8 cycles ahead of its take edge and at most 28
    held, over two top-up sessions with a BIST session between them."""
    params = SMALL
    run = Globals(sessions=3, div_sel=div_sel, timeout=1)
    sessions = [topup(patterns=30), bist(), topup(patterns=20, init=5)]
    config = receive()
    assert config_check.check(run, sessions, params, stream=config) == (0, 0)
    take_edges = stream.StreamRunTimeline(run, sessions, params, config).take_edges()
    packet_format = stream.PacketFormat(params["SSN_WIDTH"], config.packet_cycles)
    field = stream.Field.of(config, params["NUM_CHANNELS"])
    for phase in (-1, 0, 1):
        def write_edge(packet):
            return packet_format.write_cycle(field, packet) + phase
        packets = stream.tester_schedule(take_edges, write_edge)
        margins = stream.schedule_margins(take_edges, [write_edge(p) for p in packets])
        assert margins.ok, f"DIV {run.div}, phase {phase}: late {margins.late[:4]}, " \
            f"{margins.most_held} held"
    progress(f"DIV {run.div}: {len(take_edges)} words, schedule margins kept")


def test_held_word():
    """A held word goes no earlier than its packet, and the words after it follow it."""
    take_edges = [100 + 4 * k for k in range(40)]
    packets = stream.tester_schedule(take_edges, lambda packet: packet, held={5: 300})
    assert packets[:5] == [32, 33, 34, 35, 36]
    assert packets[5:8] == [300, 301, 302]
    assert stream.tester_schedule(take_edges, lambda packet: packet)[5] == 37


def test_schedule_margins_catch_a_bad_tester():
    """A tester that ignores the 24-word rule overfills the FIFO, and one that sends each
    word just before its take edge is late."""
    params = SMALL
    run = Globals(sessions=1, div_sel=0, timeout=1)
    sessions = [topup(patterns=4)]
    config = receive()
    take_edges = stream.StreamRunTimeline(run, sessions, params, config).take_edges()
    packet_format = stream.PacketFormat(params["SSN_WIDTH"], 1)
    field = stream.Field.of(config, params["NUM_CHANNELS"])

    def write_edge(packet):
        return packet_format.write_cycle(field, packet)
    eager = stream.tester_schedule([0] * len(take_edges), write_edge)
    margins = stream.schedule_margins(take_edges, [write_edge(p) for p in eager])
    assert not margins.ok and margins.most_held > stream.MAX_HELD_WORDS
    tardy = [take - 4 for take in take_edges]
    assert stream.schedule_margins(take_edges, tardy).late == list(range(len(take_edges)))


def test_stream_run_outcome():
    params = SMALL
    sweep = SweepCutModel(params["NUM_CHAINS"], params["MAX_CHAIN_LEN"], params["NUM_DOMAINS"],
                          params["NUM_TP_CTRL"], params["NUM_TP_OBS"])
    cut = SweepCutAdapter(sweep)
    model = LbistModel({**params, **cut.model_params()})
    rng = random.Random(9)
    run = Globals(sessions=1, div_sel=0, timeout=8, seeds=[rng.getrandbits(32) | 1] * 8)
    session = topup(patterns=3, checkpoint=1)
    session.channel_words = [[rng.getrandbits(2) for _ in range(24)] for _ in range(4)]
    run.goldens = model.goldens_for(run, [session], cut)

    # Words of the run are the pin-mode channel words, load by load
    words = stream.topup_words(model, run, [session])
    assert words == [word for load in session.channel_words for word in load]

    # A stream error aborts with bits 2 and 7 and source 4
    result = stream.stream_run(model, run, [session], cut, receive(), abort=(0, -1, "stream"),
                               overrun=True)
    assert result.sticky == regs.STICKY_DONE | regs.STICKY_ABORTED | regs.STICKY_STREAM_ERROR
    assert result.error_info == 4 << 12
    assert regs.decode_error_info(result.error_info)["abort_source"] == 4

    # A refused run keeps the records of the run before
    passed = stream.stream_run(model, run, [session], cut, receive())
    refused = stream.stream_run(model, run, [session], cut, receive(packet_cycles=3), prior=passed)
    assert refused.error_code == 24 and refused.records == passed.records
    assert refused.sticky == passed.sticky | regs.STICKY_CONFIG_ERROR

    # Raw words of a re-run: stream bit t of every group as one word
    rerun_run = Globals(sessions=1, div_sel=1, timeout=8, seeds=run.seeds)
    result = stream.stream_run(model, rerun_run, [rerun(), bist()], cut,
                               StreamConfig(source=1, node_enable=1, transmit=1))
    trace = result.sessions[0].trace
    raw = stream.raw_words(trace, params["NUM_CHANNELS"])
    unload = timeline.raw_unload_length(params)
    assert len(raw) == trace.raw_streams.shape[0] * unload
    assert all(raw[t] & 1 == trace.raw_streams[0, 0, t] for t in range(unload))
    progress(f"stream error outcome, refused run and {len(raw)} raw words")


def test_mixed_build():
    """The two-build bench keeps the large die's structure, and its shortened chains leave the
    bandwidth verdicts of the specification for a large and a small die on 8 lanes."""
    large, small = (build.params() for build in STREAM_BUILDS["stream_mixed"].dies)
    assert (large["NUM_CHANNELS"], large["NUM_DOMAINS"], large["PRPG_WIDTH"],
            large["MISR_WIDTH"]) == (16, 8, 64, 64)
    assert (small["NUM_CHANNELS"], small["NUM_DOMAINS"], small["PRPG_WIDTH"]) == (2, 2, 32)
    assert large["SSN_WIDTH"] == small["SSN_WIDTH"] == 8
    parts = large["NUM_CHANNELS"] + 1 + small["NUM_CHANNELS"] + 1
    packet_cycles = -(-parts // 8)
    assert packet_cycles == 3
    offsets = (0, large["NUM_CHANNELS"] + 1)
    for params, offset in zip((large, small), offsets):
        config = receive(packet_cycles=packet_cycles, offset=offset)
        session = Session(mode=regs.MODE_TOPUP, domains=(1 << params["NUM_DOMAINS"]) - 1,
                          patterns=2, **FOUR_SLOTS)
        for div_sel, expected in ((0, 24), (1, 0), (2, 0)):
            run = Globals(sessions=1, div_sel=div_sel, timeout=1)
            code, _ = config_check.check(run, [session], params, stream=config)
            assert code == expected, f"DIV {run.div}, {params['NUM_CHANNELS']} channels: code {code}"
    progress(f"large and small dies on {packet_cycles}-cycle packets: DIV 2 refused, 4 and 8 "
             "accepted")
