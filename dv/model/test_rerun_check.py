# Configuration check of re-run sessions

import pytest

from dv.model import config_check, regs
from dv.model.build_params import SMALL_BUILD
from dv.model.regs import Globals, Session


def progress(message):
    print(f"[test_rerun_check] {message}", flush=True)


def rerun_config():
    """Session 0 is BIST with 10 intervals, session 1 re-runs its interval 9, session 2
    is top-up and session 3 is left at its reset values."""
    run = Globals(sessions=2, seeds=[1] * 8)
    sessions = [
        Session(domains=0b11, patterns=100, reseed=25, checkpoint=11, seed_base=4),
        Session(mode=regs.MODE_RERUN, diag_session=0, diag_interval=9),
        Session(mode=regs.MODE_TOPUP, domains=0b01, patterns=4),
    ]
    return run, sessions


def test_valid_rerun_passes():
    run, sessions = rerun_config()
    assert config_check.check(run, sessions, SMALL_BUILD) == (0, 0)
    assert config_check.rerun_patterns(sessions[0], 9) == (99, 100)
    assert config_check.rerun_patterns(sessions[0], 0) == (0, 11)
    assert config_check.rerun_patterns(Session(patterns=7), 0) == (0, 7)


def set_target_field(name, value):
    return lambda r, s: setattr(s[0], name, value)


CASES = [
    ("memory mode 3 before the target", lambda r, s: (setattr(s[1], "mode", 3),
                                                      setattr(s[1], "mbist_mode", 3),
                                                      setattr(s[1], "diag_session", 7)), (5, 1)),
    ("memory session ignores its target", lambda r, s: (setattr(s[1], "mode", 3),
                                                        setattr(s[1], "diag_session", 7)), (16, 1)),
    ("target past NUM_SESSIONS", lambda r, s: setattr(s[1], "diag_session", 4), (14, 1)),
    ("target 7", lambda r, s: setattr(s[1], "diag_session", 7), (14, 1)),
    ("target is top-up", lambda r, s: setattr(s[1], "diag_session", 2), (14, 1)),
    ("target is a re-run", lambda r, s: setattr(s[1], "diag_session", 1), (14, 1)),
    ("target left at reset values", lambda r, s: setattr(s[1], "diag_session", 3), (6, 1)),
    ("target has no patterns", set_target_field("patterns", 0), (6, 0)),
    ("target has an empty domain set", set_target_field("domains", 0), (7, 0)),
    ("target pulse past slot 15",
     lambda r, s: s[0].pulse_start.__setitem__(1, 15) or s[0].pulse_count.__setitem__(1, 2),
     (8, 0)),
    ("target seeds past the table", set_target_field("reseed", 20), (9, 0)),
    ("target goldens past the table", set_target_field("golden_base", 23), (10, 0)),
    ("target fill 5", set_target_field("fill", 5), (11, 0)),
    ("target X slice past the chain",
     lambda r, s: (setattr(s[0], "dynamic_masking", 1), s[0].xslices.__setitem__(0, 256)), (13, 0)),
    ("interval past the last", lambda r, s: setattr(s[1], "diag_interval", 10), (15, 1)),
    ("interval 0xFFFF", lambda r, s: setattr(s[1], "diag_interval", 0xFFFF), (15, 1)),
    ("one interval without checkpoints",
     lambda r, s: (setattr(s[0], "checkpoint", 0), setattr(s[1], "diag_interval", 1)), (15, 1)),
    ("target code before the interval",
     lambda r, s: (setattr(s[0], "fill", 6), setattr(s[1], "diag_interval", 40)), (11, 0)),
]


@pytest.mark.parametrize("name,change,expected", CASES, ids=[case[0] for case in CASES])
def test_rerun_codes(name, change, expected):
    run, sessions = rerun_config()
    change(run, sessions)
    assert config_check.check(run, sessions, SMALL_BUILD) == expected
    progress(f"{name}: code {expected[0]} in session {expected[1]}")


def test_target_fields_checked_in_the_rerun_session():
    # The target stands outside the run, so only the re-run can report its fields
    run = Globals(sessions=1, seeds=[1] * 8)
    target = Session(domains=0b01, patterns=8, checkpoint=4, fill=5)
    sessions = [Session(mode=regs.MODE_RERUN, diag_session=2, diag_interval=1),
                Session(domains=1, patterns=1), target]
    assert config_check.check(run, sessions, SMALL_BUILD) == (config_check.FILL, 0)
    target.fill = 0
    assert config_check.check(run, sessions, SMALL_BUILD) == (0, 0)
    sessions[0].diag_interval = 2
    assert config_check.check(run, sessions, SMALL_BUILD) == (config_check.RERUN_INTERVAL, 0)

    # Ignore the re-run session's own fields
    sessions[0] = Session(mode=regs.MODE_RERUN, diag_session=2, diag_interval=0, patterns=0,
                          domains=0, fill=7, golden_base=1000, seed_base=63, reseed=1)
    assert config_check.check(run, sessions, SMALL_BUILD) == (0, 0)
    progress("target outside the run checked through the re-run, own fields ignored")


def test_target_missing_from_the_list_reads_as_reset():
    run = Globals(sessions=1)
    sessions = [Session(mode=regs.MODE_RERUN, diag_session=3)]
    assert config_check.check(run, sessions, SMALL_BUILD) == (config_check.PATTERNS_ZERO, 0)


def test_earlier_session_wins_over_rerun():
    run, sessions = rerun_config()
    sessions[0].fill = 5
    sessions[1].diag_session = 5
    assert config_check.check(run, sessions, SMALL_BUILD) == (11, 0)


def test_modes_without_rerun():
    run, sessions = rerun_config()
    assert config_check.check(run, sessions, SMALL_BUILD, (regs.MODE_BIST,)) == (5, 1)


def test_check_cycles():
    run, sessions = rerun_config()
    assert config_check.check_cycles(run, sessions) == 8 + 16 + 32
    run.sessions = 1
    assert config_check.check_cycles(run, sessions) == 8 + 8
    run.sessions = 0
    assert config_check.check_cycles(run, sessions) == 8 + 8
    sessions[0] = Session(mode=regs.MODE_RERUN)
    assert config_check.check_cycles(run, sessions) == 8 + 8 + 32
    sessions[0] = Session(mode=regs.MODE_BIST)
    run.sessions = 3
    sessions[2] = Session(mode=regs.MODE_RERUN)
    assert config_check.check_cycles(run, sessions) == 8 + 24 + 64
