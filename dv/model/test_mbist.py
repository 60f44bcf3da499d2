# Memory BIST session model tests

import random

import numpy as np
import pytest

from dv.model import mbist, regs
from dv.model.build_params import SMALL_BUILD, SMALL_MEMORIES
from dv.model.lbist_model import LbistModel
from dv.model.mbist import (CAPTURE, NOP, PASS_END, PASS_START, READ, SHIFT, UPDATE, WRITE,
                            Collar, CollarConfig, MbistModel, RepairWord)
from dv.model.mbist_sram import Fault, SramModel
from dv.model.regs import Globals, Session
from dv.model.tiny_cut import TinyCut


def progress(message):
    print(f"[test_mbist] {message}", flush=True)


SMALL_COLLARS = [CollarConfig(12, 16, 1, 1, 1, 2), CollarConfig(10, 32, 2, 2, 2, 1),
                 CollarConfig(8, 8, 4, 1, 0, 0), CollarConfig(6, 128, 8, 2, 4, 2)]


def small_model(faults=None):
    faults = faults or {}
    collars = []
    for m, config in enumerate(SMALL_COLLARS):
        sram = SramModel(config.addr_width, config.data_width, config.col_mux, config.spare_rows,
                         config.spare_cols, faults=faults.get(m, ()), seed=m)
        collars.append(Collar(config, sram))
    return MbistModel(SMALL_MEMORIES, collars)


def memory_session(mode, algorithm=1, backgrounds=1, mem_set=0xF):
    return Session(mode=regs.MODE_MEMORY, mbist_mode=mode, algorithm=algorithm,
                   backgrounds=backgrounds, mem_set=mem_set)


# Pass and session shape


def test_pass_length():
    model = small_model()
    for algorithm, ops in ((0, 5), (1, 10), (2, 22)):
        assert mbist.ops_per_address(algorithm) == ops
    for mem_set, depth in ((0b1000, 64), (0b0100, 256), (0b1010, 1024), (0b0001, 4096)):
        session = memory_session(0, 2, 0b1011, mem_set)
        assert model.timing(session).pass_length == 3 * 22 * depth
    progress("P = B * K * D with D from the deepest selected memory")


def test_bus_cycles_of_a_repair_session():
    model = small_model()
    session = memory_session(1, 0, 0b0011, 0b1000)
    cycles = model.bus_cycles(session)
    length = 2 * 5 * 64
    op = cycles["op"]
    expected = [PASS_START] + [None] * length + [NOP] * 8 + [PASS_END] + [NOP] * 16
    expected = expected * 2 + [NOP] * 4 + [CAPTURE] + [SHIFT] * 1024
    assert len(op) == len(expected)
    for index, value in enumerate(expected):
        if value is None:
            assert op[index] in (READ, WRITE)
        else:
            assert op[index] == value, f"cycle {index}"
    first = 1
    assert cycles["pass"][first + length + 8] == 0 and cycles["repair"][first + length + 8] == 1
    verify = length + 26
    assert cycles["pass"][verify] == 1 and cycles["repair"][verify] == 0
    assert cycles["pass"][verify + 1:verify + 1 + length].tolist() == [1] * length
    assert cycles["repair"][verify + 1:verify + 1 + length].tolist() == [0] * length
    nops = op == NOP
    for name in ("addr", "data", "background", "element", "pass", "repair"):
        assert not cycles[name][nops].any(), f"{name} is not zero in a NOP cycle"
    assert cycles["addr"][first:first + 3].tolist() == [0, 1, 2]
    assert cycles["background"][first + length - 1] == 1
    timing = model.timing(session)
    assert timing.first_op == SMALL_MEMORIES["MBIST_PIPE"] + 2
    assert timing.last_shift == timing.first_op + len(op) - 1
    assert timing.chain_start == timing.first_op + 2 * (length + 26)
    progress(f"repair session of memory 3: {len(op)} bus cycles, last SHIFT in cycle "
             f"{timing.last_shift} after E0")


def test_repair_load_schedule():
    model = small_model()
    cycles = model.bus_cycles(memory_session(2, mem_set=0b0010))
    expected = [NOP] * 4 + [SHIFT] * 1024 + [UPDATE, CAPTURE] + [SHIFT] * 1024
    assert cycles["op"].tolist() == expected
    assert model.run_domains(2, 0b0010) == [0, 1]
    assert model.run_domains(0, 0b0100) == [0]


# Collar behaviour


def design_review_model():
    # Bit lines 3 and 9 and row 200 of memory 0 stuck at 0
    faults = {0: [Fault("stuck_column", column=3, value=0), Fault("stuck_column", column=9, value=0),
                  Fault("stuck_row", row=200, value=0)]}
    return small_model(faults)


@pytest.mark.parametrize("algorithm", [0, 1, 2])
def test_design_review_map_is_repaired(algorithm):
    model = design_review_model()
    result = model.run_session(memory_session(1, algorithm, 0b0001, 0b0001))
    window = model.windows[0]
    assert window[0] & 7 == mbist.REPAIRED
    assert model.collars[0].applied == RepairWord([200], [3, 9])
    assert window[5:8] == RepairWord([200], [3, 9]).words()
    assert window[2:5] == window[5:8]
    assert result.repaired and not result.fail
    verify_fails = [entry for entry in result.fail_order[0] if entry[0] == 1]
    assert verify_fails == []
    progress(f"algorithm {algorithm}: repaired with row 200 and columns 3 and 9, "
             f"{window[0] >> 16} fails in the test pass")


def test_first_fail_log_and_count():
    faults = {1: [Fault("stuck_at", cell=(5, 7 * 2 + 1), value=1)]}
    model = small_model(faults)
    model.run_session(memory_session(0, 1, 0b0001, 0b0010))
    window = model.windows[1]

    # Address 11 is row 5 at mux 1, bit 7 reads 1 in every r0 of March C-
    assert window[0] == mbist.FAILED | 3 << 16
    assert window[1] == 11 | 7 << 16 | 1 << 24 | 0 << 28 | 1 << 31
    assert model.windows[0] == [0] * 8
    progress(f"first fail word {window[1]:#010x}")


def test_fail_count_saturates():
    faults = {0: [Fault("stuck_row", row=row, value=1) for row in range(4096)]}
    model = small_model(faults)
    model.run_session(memory_session(0, 2, 0b1111, 0b0001), fast=False)
    assert model.windows[0][0] >> 16 == 0xFFFF


def test_unrepairable_and_failed_after_repair():
    faults = {2: [Fault("stuck_at", cell=(3, 0), value=1)],
              3: [Fault("stuck_row", row=r, value=0) for r in (1, 2, 3, 4, 5)]}
    model = small_model(faults)
    result = model.run_session(memory_session(1, 1, 0b0001, 0b1100))

    # Memory 2 has no spares, memory 3 runs out of its four rows
    assert model.windows[2][0] & 7 == mbist.UNREPAIRABLE
    assert model.windows[3][0] & 7 == mbist.UNREPAIRABLE
    assert result.fail and not result.repaired

    # A spare that is itself faulty leaves the memory failing after repair
    faults = {0: [Fault("stuck_at", cell=(17, 4), value=1), Fault("stuck_at", cell=(4096, 4), value=1)]}
    model = small_model(faults)
    result = model.run_session(memory_session(1, 1, 0b0001, 0b0001))
    assert model.windows[0][0] & 7 == mbist.FAILED_REPAIR
    assert model.collars[0].applied.rows == [17]
    assert result.fail and not result.repaired


def test_repair_load_then_test_keeps_the_fused_row():
    faults = {0: [Fault("stuck_at", cell=(0x35, 2), value=1), Fault("stuck_at", cell=(0x80, 5), value=0)]}
    model = small_model(faults)
    fused = RepairWord([0x35], [None, None])
    model.write_repair(0, fused)
    model.write_repair(2, RepairWord([], []).words())
    model.run_session(memory_session(2, mem_set=0b0001))
    assert model.collars[0].applied == fused
    assert model.windows[0][0] == 0 and model.windows[0][2:5] == fused.words()

    result = model.run_session(memory_session(1, 1, 0b0001, 0b0001))
    assert model.collars[0].applied == RepairWord([0x35], [5, None])
    assert model.windows[0][0] & 7 == mbist.REPAIRED
    assert result.repaired
    progress("fused row 0x35 kept, row 0x80 bit 5 repaired by a column")


def test_windows_written_only_for_selected_memories():
    model = small_model({3: [Fault("stuck_at", cell=(0, 0), value=1)]})
    for m in range(4):
        model.windows[m] = [0x1000 * (m + 1) + w for w in range(8)]
    model.start()
    result = model.run_session(memory_session(0, 0, 0b0001, 0b0100))
    assert model.windows[2][0] == mbist.PASSED
    for m in (0, 1, 3):
        assert model.windows[m][:2] == [0, 0]
        assert model.windows[m][2:] == [0x1000 * (m + 1) + w for w in range(2, 8)]
    assert {memory for memory, _, _ in result.window_writes} == {2}

    # The block sends every window, memory 3's first
    assert result.sent[:8] == model.windows[3][:2] + [0x4000 + w for w in range(2, 8)]
    progress("only window 2 written, every window sent")


def test_repair_load_ignores_fields_past_the_memory():
    model = small_model()
    words = RepairWord([0xFFFF, 0x1234, 7, 9], [0x7F, 0x55]).words()
    model.write_repair(2, words)
    model.write_repair(1, words)
    model.run_session(memory_session(2, mem_set=0b0110))

    # Memory 2 has no spares, memory 1 has 2 rows of 9 bits and a column of 5 bits
    assert model.collars[2].applied == RepairWord([], [])
    assert model.windows[2][2:8] == [0, 0, 0, 0, 0, 0]
    assert model.collars[1].applied == RepairWord([0x1FF, 0x034], [0x1F])
    assert model.windows[1][5:8] == RepairWord([0x1FF, 0x034], [0x1F]).words()


def test_abort_keeps_the_last_applied_repair():
    faults = {0: [Fault("stuck_row", row=9, value=0)]}
    model = small_model(faults)
    session = memory_session(1, 0, 0b0001, 0b0001)
    timing = model.timing(session)
    result = model.run_session(session, stop_cycle=timing.pass_length + 30)
    assert result.aborted and not result.ran
    assert model.collars[0].applied.rows == [9]
    assert model.windows[0][0] == 0 and result.window_writes == []

    # An abort in the chain shift writes the complete words only
    model = small_model(faults)
    stop = timing.chain_start - timing.first_op + 5 + 256 * 3 + 70
    result = model.run_session(session, stop_cycle=stop)
    assert [(m, w) for m, w, _ in result.window_writes] == [(0, 0), (0, 1)]
    assert model.windows[0][0] & 7 == mbist.REPAIRED


def test_fast_path_matches_full_simulation():
    rng = random.Random(5)
    kinds = ["stuck_at", "transition_up", "transition_down", "read_destructive",
             "inversion_coupling", "idempotent_coupling", "state_coupling", "decoder_other",
             "decoder_multi", "decoder_none"]
    config = CollarConfig(6, 8, 2, 1, 2, 1)
    rows, columns = 32 + 2, (8 + 1) * 2
    for trial in range(40):
        faults = []
        addresses = rng.sample(range(64), 6)
        for kind in rng.sample(kinds, 3):
            cell = (rng.randrange(rows), rng.randrange(columns))
            other = (rng.randrange(rows), rng.randrange(columns))
            if kind.startswith("decoder"):
                faults.append(Fault(kind, address=addresses.pop(), target=addresses.pop(),
                                    value=rng.randrange(2)))
            else:
                faults.append(Fault(kind, cell=cell, aggressor=other, trigger=rng.randrange(2),
                                    value=rng.randrange(2)))
        outcomes = []
        for fast in (True, False):
            sram = SramModel(6, 8, 2, 2, 1, faults=faults, seed=trial)
            params = dict(NUM_MEMS=1, MBIST_ADDR_WIDTH=6, MBIST_PIPE=1, MEM_ADDR_WIDTH=6,
                          MEM_DOMAIN=0)
            model = MbistModel(params, [Collar(config, sram)])
            result = model.run_session(memory_session(1, trial % 3, 1 + trial % 15, 1), fast=fast)
            outcomes.append((model.windows[0], result.fail_order[0]))
        assert outcomes[0] == outcomes[1], f"trial {trial}: {faults}"
    progress("40 random fault sets give the same windows and fail order on both paths")


def test_background_layout():
    # Checkerboard on COL_MUX 2: bit b of address a is (row + 2b + mux) mod 2
    assert mbist.background_word(1, 0, 4, 2) == 0b0000
    assert mbist.background_word(1, 1, 4, 2) == 0b1111
    assert mbist.background_word(1, 2, 4, 2) == 0b1111
    assert mbist.background_word(1, 0, 4, 1) == 0b1010
    assert mbist.background_word(2, 3, 4, 2) == 0b1111
    assert mbist.background_word(3, 1, 4, 2) == 0b1111
    assert mbist.background_word(3, 0, 4, 1) == 0b1010


# Session list


def test_memory_session_in_a_run():
    faults = {0: [Fault("stuck_column", column=3, value=0)]}
    memories = small_model(faults)
    model = LbistModel(SMALL_BUILD, mbist=memories)
    run = Globals(sessions=2, seeds=[0x1234_5678] * 8)
    sessions = [memory_session(1, 1, 0b0001, 0b0011), Session(domains=1, patterns=4)]
    cut = TinyCut(model.chain_lengths, model.chain_domains)
    run.goldens = model.goldens_for(run, sessions, cut)
    result = model.run(run, sessions, cut)
    assert result.records[0].words()[0] == 0b1001
    assert result.records[1].ran and not result.records[1].fail
    assert result.sticky == regs.STICKY_DONE | regs.STICKY_MEM_REPAIRED
    assert result.windows[0][0] & 7 == mbist.REPAIRED
    assert result.windows[1][0] & 7 == mbist.PASSED

    # A second run keeps the repair and clears words 0 and 1 at START
    sessions[0] = memory_session(0, 0, 0b0001, 0b0001)
    result = model.run(run, sessions, cut)
    assert result.windows[0][0] == mbist.PASSED
    assert result.windows[1][:2] == [0, 0]
    assert result.sticky == regs.STICKY_DONE
    progress(f"repair then logic session: RES_STATUS {result.records[0].words()[0]:#x}")


def test_memory_session_abort_in_a_run():
    model = LbistModel(SMALL_BUILD, mbist=small_model())
    run = Globals(sessions=1)
    result = model.run(run, [memory_session(0, 0, 0b0001, 0b0001)], None, abort=(0, 100, "key"))
    assert result.records[0].words()[0] == 0b100
    assert result.sticky == regs.STICKY_DONE | regs.STICKY_ABORTED
    bad = model.run(run, [memory_session(0, 5, 0b0001, 0b0001)], None)
    assert (bad.error_code, bad.sticky & regs.STICKY_CONFIG_ERROR) == (17, regs.STICKY_CONFIG_ERROR)
