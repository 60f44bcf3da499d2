"""Memory BIST controller unit tests"""

import cocotb
import pytest

from dv.common.runner import REPO_ROOT, run_cocotb
from mbist_bench import (
    END_CYCLES,
    MODE_LOAD,
    MODE_REPAIR,
    MODE_TEST,
    NOP,
    OP_NAMES,
    PASS_END,
    PASS_START,
    READ,
    SEGMENT_BITS,
    SHIFT,
    STATUS_FAILS,
    STATUS_REPAIRED,
    WORDS,
    WRITE,
    WRITE_LIMIT,
    MbistBench,
    Params,
    Session,
    depth,
    expected_kinds,
    pass_length,
    progress,
    session_stream,
)

SEED = 20261221

BUILDS = {
    "tiny_pipe1": Params(2, 3, 5, (4, 5), (2, 0), 1),
    "tiny_pipe4": Params(2, 3, 5, (4, 5), (2, 0), 4),
    "small": Params(4, 2, 12, (12, 10, 8, 6), (0, 1, 0, 1), 1),
    "large": Params(16, 8, 14, (14, 12, 10, 8, 14, 12, 10, 8, 11, 9, 7, 5, 13, 6, 4, 12),
                    (0, 1, 2, 3, 4, 5, 6, 7, 0, 1, 2, 3, 4, 5, 6, 7), 2),
}


def build_params():
    name = cocotb.plusargs["build"]
    return BUILDS[name]


def shallow_memories(params, count):
    """The count shallowest memories, so that passes stay short at every size."""
    order = sorted(params.all_memories, key=lambda memory: (params.widths[memory], memory))
    return tuple(sorted(order[:count]))


def deepest_memory(params):
    return params.widths.index(params.addr_width)


# Checks of one run against the specification

def word_text(word):
    return f"{OP_NAMES[word[0]]} addr {word[1]} data {word[2]} bg {word[3]} el {word[4]} " \
           f"pass {word[5]} repair {word[6]}"


def word_matches(want, got):
    return all(expected is None or expected == value for expected, value in zip(want, got))


def check_run(bench, run):
    params = bench.params
    session = run.session
    records = run.records
    cycles = sorted(records)
    errors = []

    # E0 is the edge that takes seq_mb_start, mb_active falls at edge L
    active = [cycle for cycle in cycles if records[cycle].active]
    assert active, "mb_active never rose"
    first_active = active[0]
    assert first_active == run.start_edge, \
        f"mb_active rose at edge {first_active}, seq_mb_start was taken at {run.start_edge}"
    fall = active[-1] + 1
    assert all(records[cycle].active for cycle in range(first_active, fall)), "mb_active dropped"
    done = [cycle for cycle in cycles if records[cycle].done]
    assert done == [fall], f"mb_done in cycles {done}, expected only {fall}"

    # Bus stream from the first operation cycle, cut by the abort
    first_op = first_active + params.pipe + 2
    cut = None if run.abort_edge is None else run.abort_edge + params.pipe
    kinds, length = expected_kinds(params, session)
    shift_cycles = {"shift0": [], "shift1": []}
    pass_counts = []
    cycle = first_op
    for cycle_before in range(cycles[0], first_op):
        if records[cycle_before].word != (NOP, 0, 0, 0, 0, 0, 0):
            errors.append(f"cycle {cycle_before}: {word_text(records[cycle_before].word)} "
                          f"before the first operation cycle {first_op}")
    counting = None
    for kind, want in session_stream(params, session):
        if cut is not None and cycle >= cut:
            break
        if cycle >= fall:
            errors.append(f"cycle {cycle}: session ended inside the stream ({kind})")
            break
        got = records[cycle].word
        if not word_matches(want, got):
            errors.append(f"cycle {cycle} ({kind}, offset {cycle - first_op}): "
                          f"{word_text(got)}, expected {word_text(want)}")
            if len(errors) > 20:
                break
        if kind in shift_cycles and got[0] == SHIFT:
            shift_cycles[kind].append(cycle)
        if got[0] == PASS_START:
            counting = 0
        elif got[0] in (READ, WRITE) and counting is not None:
            counting += 1
        elif got[0] == PASS_END and counting is not None:
            pass_counts.append(counting)
            counting = None
        cycle += 1
    stream_end = cycle
    last_op = max((c for c in cycles if records[c].word[0] != NOP), default=None)
    for cycle_after in range(stream_end, cycles[-1] + 1):
        if records[cycle_after].word != (NOP, 0, 0, 0, 0, 0, 0):
            errors.append(f"cycle {cycle_after}: {word_text(records[cycle_after].word)} "
                          f"after the end of the stream at {stream_end}")
            break

    # Pass length P = B * K * D, from the table's K column
    if cut is None and session.mode != MODE_LOAD:
        expected_passes = 2 if session.mode == MODE_REPAIR else 1
        assert pass_counts == [pass_length(params, session)] * expected_passes, \
            f"pass lengths {pass_counts}, expected {expected_passes} of {pass_length(params, session)}"

    # Session end
    if cut is None:
        last_shift = stream_end - 1
        if fall != last_shift + END_CYCLES + 2:
            errors.append(f"mb_active fell at edge {fall}, last SHIFT in cycle {last_shift}")
    else:
        if fall > run.abort_edge + params.pipe + 16:
            errors.append(f"aborted session ended at edge {fall}, abort at {run.abort_edge}")
        if last_op is not None and fall < last_op + END_CYCLES + 2:
            errors.append(f"aborted session ended at edge {fall}, last operation {last_op}")

    # Run domains, memory set and pulses: the last pulse is at edge L - 2
    collar_domains = params.domain_mask(params.all_memories)
    run_domains = collar_domains if session.mode == MODE_LOAD else \
        params.domain_mask(session.memories)
    chain_from = None
    if session.mode != MODE_LOAD:
        chain_first = first_op + kinds["chain_lead"]
        if cut is None or chain_first < cut:
            chain_from = chain_first - 1
    for cycle in cycles:
        want = 0
        if first_active <= cycle <= fall - 4:
            want = run_domains
            if chain_from is not None and cycle >= chain_from:
                want |= collar_domains
        if records[cycle].domains != want:
            errors.append(f"cycle {cycle}: mb_domains_run {records[cycle].domains:#x}, "
                          f"expected {want:#x}")
        want_sel = session.mem_set if first_active <= cycle <= fall - 2 else 0
        if records[cycle].mem_sel != want_sel:
            errors.append(f"cycle {cycle}: mbist_mem_sel {records[cycle].mem_sel:#x}, "
                          f"expected {want_sel:#x}")
        if len(errors) > 30:
            break

    # Window writes: one per word of a selected memory, at most 4 cycles after its last bit
    segments = {}
    if session.mode == MODE_LOAD:
        for memory in params.all_memories:
            repair = [run.windows_before[(memory, word)] for word in (5, 6, 7)]
            for word, data in enumerate([0, 0] + repair + repair):
                segments[(memory, word)] = data
    else:
        segments = dict(run.images)
    expected_writes = []
    for run_index, kind in enumerate(("shift0", "shift1")):
        if session.mode == MODE_LOAD and run_index == 0:
            continue
        for shift, shift_cycle in enumerate(shift_cycles[kind]):
            if shift % 32 != 31:
                continue
            memory = params.num_mems - 1 - shift // SEGMENT_BITS
            word = (shift % SEGMENT_BITS) // 32
            if memory in session.memories:
                expected_writes.append((shift_cycle, memory, word, segments[(memory, word)]))
    observed = [(cycle, records[cycle].wr_index, records[cycle].wr_word, records[cycle].wdata)
                for cycle in cycles if records[cycle].win_we]
    if len(observed) != len(expected_writes):
        errors.append(f"{len(observed)} window writes, expected {len(expected_writes)}")
    for (shift_cycle, memory, word, data), (cycle, index, got_word, got) in zip(
            expected_writes, observed):
        if (index, got_word, got) != (memory, word, data):
            errors.append(f"cycle {cycle}: write of window {index} word {got_word} = {got:#010x}, "
                          f"expected window {memory} word {word} = {data:#010x}")
        elif not shift_cycle + 2 <= cycle <= shift_cycle + 1 + WRITE_LIMIT:
            errors.append(f"cycle {cycle}: write of window {memory} word {word} is not within "
                          f"{WRITE_LIMIT} cycles of its last bit at edge {shift_cycle + 2}")

    # Session results from the status words that were written
    written_status = [segments[(memory, 0)] & 7 for _, memory, word, _ in expected_writes
                      if word == 0]
    want_fail = int(any(status in STATUS_FAILS for status in written_status))
    want_repaired = int(any(status == STATUS_REPAIRED for status in written_status))
    got = (records[fall].res_fail, records[fall].res_repaired)
    if got != (want_fail, want_repaired):
        errors.append(f"mb_res_fail, mb_res_repaired {got}, expected {(want_fail, want_repaired)}")

    for line in errors[:30]:
        bench.dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches in session: {session.describe()}"
    return expected_writes, shift_cycles


async def check_state(bench, run, expected_writes, shift_cycles):
    """Windows, collar segments and repair words after the session."""
    params = bench.params
    session = run.session
    windows = dict(run.windows_before)
    for _, memory, word, data in expected_writes:
        windows[(memory, word)] = data
    got = await bench.read_all("tb_win_peek")
    wrong = [key for key in windows if got[key] != windows[key]]
    assert not wrong, f"windows {wrong[:8]} differ after the session"

    chain = params.num_mems * SEGMENT_BITS
    last_run = "shift1" if session.mode == MODE_LOAD else "shift0"
    if len(shift_cycles[last_run]) == chain:
        segments = await bench.read_all("tb_segment_peek")
        wrong = [key for key in segments if segments[key] != run.windows_before[key]]
        assert not wrong, f"collar segments {wrong[:8]} do not hold the windows sent"

    repairs = await bench.read_all("tb_repair_peek")
    want = dict(run.repairs_before)
    if session.mode == MODE_LOAD and len(shift_cycles["shift0"]) == chain and \
            (run.abort_edge is None or shift_cycles["shift1"]):
        for memory in session.memories:
            for word in (5, 6, 7):
                want[(memory, word)] = run.windows_before[(memory, word)]
    wrong = [key for key in want if repairs[key] != want[key]]
    assert not wrong, f"collar repair words {wrong[:8]} differ after the session"


async def run_and_check(bench, session, abort_cycle=None):
    progress(f"{session.describe()}, D {depth(bench.params, session)}")
    windows = {(index, word): bench.rng.getrandbits(32)
               for index in range(bench.params.num_mems) for word in range(WORDS)}
    await bench.load_windows(windows)
    run = await bench.run_session(session, abort_cycle=abort_cycle)
    expected_writes, shift_cycles = check_run(bench, run)
    await check_state(bench, run, expected_writes, shift_cycles)
    return run


async def new_bench(dut):
    params = build_params()
    bench = MbistBench(dut, params, SEED + params.num_mems + 10 * params.pipe)
    await bench.reset()
    return bench


# Sessions

def session_set(params):
    """Every session kind, with sets that keep the passes short at every size."""
    one = shallow_memories(params, 1)
    two = shallow_memories(params, 2)
    middle = (params.num_mems // 2,)
    return [
        Session(MODE_TEST, algorithm=0, backgrounds=0xF, memories=two),
        Session(MODE_TEST, algorithm=1, backgrounds=0x5, memories=one),
        Session(MODE_TEST, algorithm=2, backgrounds=0x1, memories=one),
        Session(MODE_REPAIR, algorithm=0, backgrounds=0x3, memories=two),
        Session(MODE_REPAIR, algorithm=2, backgrounds=0x8, memories=one),
        Session(MODE_LOAD, memories=middle),
        Session(MODE_LOAD, memories=tuple(params.all_memories)),
        Session(MODE_REPAIR, algorithm=1, backgrounds=0x6, memories=middle),
    ]


@cocotb.test()
async def every_session_kind(dut):
    bench = await new_bench(dut)
    for session in session_set(bench.params):
        await run_and_check(bench, session)


@cocotb.test()
async def deepest_memory_sweep(dut):
    bench = await new_bench(dut)
    params = bench.params
    deep = (deepest_memory(params),)
    await run_and_check(bench, Session(MODE_TEST, algorithm=0, backgrounds=0x1, memories=deep))
    mixed = tuple(sorted(set(deep) | set(shallow_memories(params, 1))))
    await run_and_check(bench, Session(MODE_REPAIR, algorithm=0, backgrounds=0x2, memories=mixed))


@cocotb.test()
async def back_to_back(dut):
    bench = await new_bench(dut)
    params = bench.params
    one = shallow_memories(params, 1)
    # Run each session right after the previous one, with no window reload in between
    for session in (Session(MODE_LOAD, memories=one),
                    Session(MODE_REPAIR, algorithm=1, backgrounds=0x1, memories=one),
                    Session(MODE_TEST, algorithm=0, backgrounds=0x1, memories=one)):
        progress(f"back to back: {session.describe()}")
        run = await bench.run_session(session)
        expected_writes, shift_cycles = check_run(bench, run)
        await check_state(bench, run, expected_writes, shift_cycles)


@cocotb.test()
async def aborts(dut):
    bench = await new_bench(dut)
    params = bench.params
    one = shallow_memories(params, 1)
    two = shallow_memories(params, 2)
    chain = params.num_mems * SEGMENT_BITS
    lead = params.pipe + 2

    def offset(session, kind, extra):
        return lead + expected_kinds(params, session)[0][kind] + extra

    repair = Session(MODE_REPAIR, algorithm=1, backgrounds=0x3, memories=two)
    test = Session(MODE_TEST, algorithm=0, backgrounds=0x1, memories=one)
    load = Session(MODE_LOAD, memories=two)
    passes = pass_length(params, repair)
    cases = [
        ("setup", test, 1),
        ("test pass", repair, offset(repair, "pass", passes // 3)),
        ("verify pass", repair, offset(repair, "pass_verify", passes // 2)),
        ("resolve gap", repair, offset(repair, "resolve", 3)),
        ("first shift", test, offset(test, "shift0", 0)),
        ("mid shift", test, offset(test, "shift0", chain // 2 + 13)),
        ("last word", test, offset(test, "shift0", chain - 3)),
        ("load first shift", load, offset(load, "shift0", chain // 3)),
        ("load second shift", load, offset(load, "shift1", chain - 40)),
    ]
    for name, session, cycle in cases:
        progress(f"abort in the {name}, {cycle} cycles after E0")
        session.abort_at = (name, cycle)
        await run_and_check(bench, session, abort_cycle=cycle)
        session.abort_at = None


# Builds

SOURCES = [
    REPO_ROOT / "rtl" / "bdf_mbist_ctrl.v",
    REPO_ROOT / "rtl" / "sva" / "bdf_mbist_bus_checker.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_mbist_ctrl_bind.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_mbist_cover.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_mbist_collar_cover.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_mbist_cover_bind.sv",
    REPO_ROOT / "dv" / "units" / "mbist_ctrl" / "tb_mbist_ctrl.v",
]


@pytest.mark.parametrize("build", list(BUILDS))
def test_bdf_mbist_ctrl(build, **kwargs):
    params = BUILDS[build]
    run_cocotb(
        "tb_mbist_ctrl",
        SOURCES,
        __name__,
        includes=[REPO_ROOT / "rtl" / "include"],
        parameters=params.generics(),
        build_name=f"tb_mbist_ctrl_{build}",
        plusargs=[f"+build={build}"],
        **kwargs,
    )
