# Register map and configuration check tests

import numpy as np
import pytest

from dv.model import config_check, regs
from dv.model.build_params import LARGE_MEMORIES, SMALL_BUILD
from dv.model.regs import Globals, ResultRecord, Session

LARGE_BUILD = dict(NUM_CHAINS=512, MAX_CHAIN_LEN=1024, NUM_CHANNELS=16, NUM_DOMAINS=8,
                   PRPG_WIDTH=64, MISR_WIDTH=64, NUM_SESSIONS=8, NUM_SEEDS=32, GOLDEN_DEPTH=256,
                   NUM_TP_CTRL=64, NUM_TP_OBS=64, **LARGE_MEMORIES)


def progress(message):
    print(f"[test_regs] {message}", flush=True)


# Register map


def test_global_registers():
    expected = {
        0x0000: ("ID", "RO", 0xBDF00100), 0x0020: ("CTRL", "WO", 0), 0x0024: ("RUN_CFG", "RW", 0),
        0x0028: ("STATUS", "RO", 0), 0x002C: ("STICKY", "RW1C", 0), 0x0030: ("IRQ_EN", "RW", 0),
        0x0034: ("ERROR_INFO", "RO", 0), 0x0038: ("PATTERN_LIVE", "RO", 0),
        0x0040: ("SHIFT_CFG", "RW", 0x0110), 0x0044: ("TIMEOUT", "RW", 0),
        0x0018: ("PARAM5", "RO", 10),
    }
    for address, (name, access, reset) in expected.items():
        register = regs.lookup(address, SMALL_BUILD)
        assert (register.name, register.access, register.reset) == (name, access, reset)
    for address in (0x001C, 0x003C, 0x0048, 0x0100, 0x03FC):
        assert regs.lookup(address, SMALL_BUILD) is None, f"{address:#06x} should be unmapped"
    assert regs.lookup(0x0026, SMALL_BUILD).name == "RUN_CFG"
    assert regs.START_KEY == int.from_bytes(b"STRT", "big")
    assert regs.ABORT_KEY == int.from_bytes(b"ABRT", "big")


def test_parameter_words():
    # Small build: 32 chains, 2 channels, 2 domains, 256 cells, 32-bit PRPG and MISR
    assert regs.lookup(0x0004, SMALL_BUILD).reset == 0x02020020
    assert regs.lookup(0x0008, SMALL_BUILD).reset == 0x20200100
    assert regs.lookup(0x000C, SMALL_BUILD).reset == 0x00200804
    assert regs.lookup(0x0010, SMALL_BUILD).reset == 0x00100010
    assert regs.lookup(0x0014, SMALL_BUILD).reset == 0x08010C04
    assert regs.lookup(0x0014, LARGE_BUILD).reset == 0x08020E10
    assert regs.lookup(0x0004, LARGE_BUILD).reset == 0x08100200
    assert regs.lookup(0x000C, LARGE_BUILD).reset == 0x01002008


def test_windows_follow_parameters():
    p = SMALL_BUILD
    assert regs.lookup(0x0400 + 0x40 * 3 + 0x34, p).name == "SESSION3.DIAG"
    assert regs.lookup(0x0400 + 0x40 * 3 + 0x38, p).name == "SESSION3.MBIST"
    assert regs.lookup(0x0400 + 0x40 * 3 + 0x3C, p).name == "SESSION3.MEM_SET"
    assert regs.lookup(0x0400 + 0x40 * 4, p) is None
    assert regs.lookup(0x0800 + 0x20 * 3 + 0x1C, p).access == "RO"
    assert regs.lookup(0x0800 + 0x20 * 4, p) is None
    assert regs.lookup(0x1000 + 8 * 7 + 4, p).name == "SEED7_HI"
    assert regs.lookup(0x1000 + 8 * 8, p) is None
    assert regs.lookup(0x2000, p).writable == 0xFFFFFFFF
    assert regs.lookup(0x2004, p) is None
    assert regs.lookup(0x3000 + 0x40 * 2, p).writable == 0xFFFF
    assert regs.lookup(0x3004 + 0x40 * 2, p) is None
    assert regs.lookup(0x3020 + 0x40 * 3, p).name == "SESSION3.TP_OBS0"
    assert regs.lookup(0x4000 + 8 * 31, p).reset is None
    assert regs.lookup(0x4000 + 8 * 32, p) is None
    assert regs.lookup(0x2000 + 4 * 15, LARGE_BUILD).writable == 0xFFFFFFFF
    assert regs.lookup(0x2000 + 4 * 16, LARGE_BUILD) is None
    assert regs.lookup(0x1004, LARGE_BUILD).writable == 0xFFFFFFFF
    assert regs.in_golden_window(0x4000) and not regs.in_golden_window(0x3FFC)
    assert not regs.in_golden_window(0x6000)


def test_writable_bits_of_session_words():
    p = SMALL_BUILD
    base = 0x0400
    assert regs.lookup(base + 0x00, p).writable == 0x7F17FF03
    assert regs.lookup(base + 0x10, p).writable == 0x03FF003F
    assert regs.lookup(base + 0x24, p).writable == 0x9FFF9FFF
    assert regs.lookup(base + 0x20, p).writable == 0
    assert regs.lookup(base + 0x20, LARGE_BUILD).writable == 0xFFFFFFFF
    assert regs.lookup(base + 0x38, p).writable == 0x00000FF3
    assert regs.lookup(base + 0x3C, p).writable == 0x0000FFFF


def test_memory_windows():
    p = SMALL_BUILD
    for word, name in enumerate(("MEM_STATUS", "MEM_FIRST_FAIL", "SHADOW_ROWS_LO",
                                 "SHADOW_ROWS_HI", "SHADOW_COLS")):
        register = regs.lookup(0x6000 + 0x20 * 3 + 4 * word, p)
        assert (register.name, register.access, register.reset) == (f"MEM3.{name}", "RO", 0)
    for word, (name, writable) in enumerate((("APPLIED_ROWS_LO", 0xFFFFFFFF),
                                             ("APPLIED_ROWS_HI", 0xFFFFFFFF),
                                             ("APPLIED_COLS", 0x003F7F7F))):
        register = regs.lookup(0x6000 + 0x14 + 4 * word, p)
        assert (register.name, register.access, register.writable) == (f"MEM0.{name}", "RW", writable)
    assert regs.lookup(0x6000 + 0x20 * 4, p) is None
    assert regs.lookup(0x6000 + 0x20 * 15 + 0x1C, LARGE_BUILD).name == "MEM15.APPLIED_COLS"
    assert regs.lookup(0x6000 + 0x20 * 16, LARGE_BUILD) is None
    assert regs.lookup(0x5FFC, LARGE_BUILD) is None
    assert regs.lookup(0x0030, p).writable == 0x1FF
    assert regs.lookup(0x002C, p).writable == 0x1FF
    record = ResultRecord(ran=True, repaired=True)
    assert record.words()[0] == 0x9
    assert ResultRecord.from_words(record.words()) == record
    progress("memory windows, PARAM4, STICKY bit 6 and RES_STATUS bit 3 mapped")


def random_session(rng):
    return Session(
        mode=int(rng.integers(0, 4)), domains=int(rng.integers(0, 256)),
        fill=int(rng.integers(0, 8)), dynamic_masking=int(rng.integers(0, 2)),
        init=int(rng.integers(0, 128)), patterns=int(rng.integers(0, 1 << 24)),
        reseed=int(rng.integers(0, 1 << 24)), checkpoint=int(rng.integers(0, 1 << 24)),
        seed_base=int(rng.integers(0, 64)), golden_base=int(rng.integers(0, 1024)),
        pulse_count=[int(v) for v in rng.integers(1, 5, 8)],
        pulse_start=[int(v) for v in rng.integers(0, 16, 8)],
        mask_seed=int(rng.integers(0, 1 << 62)),
        xslices=[int(v) if rng.integers(0, 2) else None for v in rng.integers(0, 8192, 8)],
        diag_session=int(rng.integers(0, 8)), diag_interval=int(rng.integers(0, 1 << 16)),
        mbist_mode=int(rng.integers(0, 4)), algorithm=int(rng.integers(0, 16)),
        backgrounds=int(rng.integers(0, 16)), mem_set=int(rng.integers(0, 1 << 16)))


def test_session_words_round_trip():
    rng = np.random.default_rng(12)
    for _ in range(200):
        session = random_session(rng)
        words = session.words(LARGE_BUILD)
        assert Session.from_words(words) == session
        for offset, value in words.items():
            register = regs.lookup(0x0400 + offset, LARGE_BUILD)
            assert value & ~register.writable == 0, f"{register.name} sets unlisted bits"
    progress("200 random sessions survive encode and decode")


def test_result_record_round_trip():
    record = ResultRecord(ran=True, fail=True, aborted=False, fail_interval=0x1234,
                          fail_pattern=0xABCDEF, fail_signature=0x0123456789ABCDEF,
                          last_signature=0xFEDCBA9876543210, intervals=77)
    words = record.words()
    assert words == [0x3, 0x1234, 0xABCDEF, 0x89ABCDEF, 0x01234567, 0x76543210, 0xFEDCBA98, 77]
    assert ResultRecord.from_words(words) == record


def test_write_sequences():
    run = Globals(sessions=2, div_sel=1, se_pre=3, se_post=2, timeout=9, irq_en=0x3F,
                  seeds=[0x1234_5678_9ABC_DEF0], static_mask=1 << 40,
                  goldens=[None, 0xAA55_AA55_0000_0001])
    writes = dict(regs.global_writes(run, LARGE_BUILD))
    assert writes[0x0040] == 0x0231 and writes[0x0024] == 2 and writes[0x0044] == 9
    assert writes[0x1000] == 0x9ABCDEF0 and writes[0x1004] == 0x12345678
    assert writes[0x2004] == 1 << 8
    assert 0x4000 not in writes and writes[0x4008] == 1 and writes[0x400C] == 0xAA55AA55
    session = Session(domains=1, patterns=5, tp_ctrl=1 << 33, tp_obs=7)
    writes = dict(regs.session_writes(session, 2, LARGE_BUILD))
    assert writes[0x3000 + 0x80 + 4] == 2 and writes[0x3020 + 0x80] == 7
    assert writes[0x0400 + 0x80 + 0x04] == 5


# Configuration check


def valid_config():
    run = Globals(sessions=2, seeds=[1] * 8)
    sessions = [Session(domains=0b11, patterns=100, reseed=25, checkpoint=10, seed_base=4,
                        golden_base=0, pulse_count=[4, 4] + [1] * 6, pulse_start=[12, 0] + [0] * 6),
                Session(domains=0b01, patterns=32, checkpoint=0, seed_base=7, golden_base=31,
                        fill=4, dynamic_masking=1, xslices=[255, None, 0] + [None] * 5)]
    return run, sessions


def test_valid_configuration_passes():
    run, sessions = valid_config()
    assert config_check.check(run, sessions, SMALL_BUILD) == (0, 0)


CASES = [
    ("sessions zero", lambda r, s: setattr(r, "sessions", 0), (1, 0)),
    ("sessions above NUM_SESSIONS", lambda r, s: setattr(r, "sessions", 5), (1, 0)),
    ("DIV select 3", lambda r, s: setattr(r, "div_sel", 3), (2, 0)),
    ("SE_PRE zero", lambda r, s: setattr(r, "se_pre", 0), (3, 0)),
    ("SE_POST zero", lambda r, s: setattr(r, "se_post", 0), (4, 0)),
    ("memory session without memories", lambda r, s: setattr(s[1], "mode", 3), (16, 1)),
    ("top-up", lambda r, s: setattr(s[0], "mode", 1), (0, 0)),
    ("re-run of session 0", lambda r, s: setattr(s[1], "mode", 2), (0, 0)),
    ("no patterns", lambda r, s: setattr(s[1], "patterns", 0), (6, 1)),
    ("empty domain set", lambda r, s: setattr(s[0], "domains", 0), (7, 0)),
    ("domain 2 of 2", lambda r, s: setattr(s[1], "domains", 0b101), (7, 1)),
    ("slot 17", lambda r, s: s[0].pulse_start.__setitem__(0, 13), (8, 0)),
    ("slot program of a domain outside the set",
     lambda r, s: s[1].pulse_start.__setitem__(1, 15) or s[1].pulse_count.__setitem__(1, 4), (0, 0)),
    ("seeds past the table", lambda r, s: setattr(s[0], "reseed", 24), (9, 0)),
    ("one seed at the last entry", lambda r, s: setattr(s[1], "seed_base", 8), (9, 1)),
    ("goldens past the table", lambda r, s: setattr(s[0], "golden_base", 23), (10, 0)),
    ("fill 5", lambda r, s: setattr(s[1], "fill", 5), (11, 1)),
    ("X slice at MAX_CHAIN_LEN", lambda r, s: s[1].xslices.__setitem__(4, 256), (13, 1)),
    ("X slice with dynamic masking off",
     lambda r, s: setattr(s[1], "dynamic_masking", 0) or s[1].xslices.__setitem__(4, 256), (0, 0)),
    ("first failing check wins", lambda r, s: (setattr(s[0], "fill", 7), setattr(s[0], "patterns", 0)),
     (6, 0)),
    ("earlier session wins", lambda r, s: (setattr(s[1], "patterns", 0), setattr(s[0], "fill", 6)),
     (11, 0)),
    ("global before session", lambda r, s: (setattr(r, "se_post", 0), setattr(s[0], "mode", 3)),
     (4, 0)),
    ("sessions outside the run are not checked",
     lambda r, s: (setattr(r, "sessions", 1), setattr(s[1], "patterns", 0)), (0, 0)),
]


@pytest.mark.parametrize("name,change,expected", CASES, ids=[case[0] for case in CASES])
def test_configuration_codes(name, change, expected):
    run, sessions = valid_config()
    change(run, sessions)
    assert config_check.check(run, sessions, SMALL_BUILD) == expected
    progress(f"{name}: code {expected[0]} in session {expected[1]}")


def test_top_up_init_code_order():
    # Top-up runs, so its INIT is checked after the fill
    session = Session(mode=1, domains=1, patterns=1, init=100)
    assert config_check.check_session(session, SMALL_BUILD) == 12
    session.fill = 5
    assert config_check.check_session(session, SMALL_BUILD) == 11
    assert config_check.seeds_used(Session(patterns=10, reseed=3)) == 4
    assert config_check.interval_count(Session(patterns=10, checkpoint=0)) == 1


MEMORY_CASES = [
    ("test of memory 0", dict(), 0),
    ("test with repair of every memory", dict(mbist_mode=1, mem_set=0xF), 0),
    ("memory mode 3", dict(mbist_mode=3), 5),
    ("memory mode 3 before an empty set", dict(mbist_mode=3, mem_set=0), 5),
    ("empty memory set", dict(mem_set=0), 16),
    ("memory 4 of 4", dict(mem_set=0b10001), 16),
    ("empty set before a bad algorithm", dict(mem_set=0, algorithm=3), 16),
    ("algorithm 3", dict(algorithm=3), 17),
    ("algorithm 15 with repair", dict(mbist_mode=1, algorithm=15), 17),
    ("algorithm before backgrounds", dict(algorithm=4, backgrounds=0), 17),
    ("no background", dict(backgrounds=0), 18),
    ("repair load ignores algorithm and backgrounds", dict(mbist_mode=2, algorithm=9, backgrounds=0), 0),
    ("repair load with an empty set", dict(mbist_mode=2, mem_set=0), 16),
    ("logic fields are not checked", dict(patterns=0, domains=0, fill=7), 0),
]


@pytest.mark.parametrize("name,fields,code", MEMORY_CASES, ids=[case[0] for case in MEMORY_CASES])
def test_memory_session_codes(name, fields, code):
    values = dict(mode=3, mbist_mode=0, algorithm=2, backgrounds=0b1111, mem_set=1)
    values.update(fields)
    session = Session(**values)
    assert config_check.check_session(session, SMALL_BUILD) == code
    run = Globals(sessions=2)
    sessions = [Session(domains=1, patterns=4), session]
    assert config_check.check(run, sessions, SMALL_BUILD) == ((code, 1) if code else (0, 0))
    progress(f"{name}: code {code}")


def test_rerun_of_a_memory_session():
    sessions = [Session(mode=3, mem_set=1, backgrounds=1), Session(mode=2, diag_session=0)]
    assert config_check.check(Globals(sessions=2), sessions, SMALL_BUILD) == (14, 1)


def test_throttle_window():
    # Threshold fields hold TEMP_WIDTH bits, the status reads not valid, stale and level 3
    p = dict(SMALL_BUILD, TEMP_WIDTH=6)
    assert regs.lookup(0x0018, p).reset == 6
    assert regs.lookup(0x7404, p).writable == 0x003F003F
    assert regs.lookup(0x740C, p).writable == 0xFFFF003F
    assert regs.lookup(0x7400, p).writable == 0xFFFFFF31
    assert (regs.lookup(0x7410, p).access, regs.lookup(0x7410, p).reset) == ("RO", 0x03800000)
    assert regs.lookup(0x7418, p).name == "THR_ADDED"
    assert regs.lookup(0x741C, p) is None
