# Throttle model tests

import pytest

from dv.model import config_check, regs, throttle
from dv.model.build_params import SMALL_BUILD
from dv.model.regs import MODE_BIST, MODE_TOPUP, Globals, Session, ThrottleConfig

PARAMS = dict(SMALL_BUILD, MAX_CHAIN_LEN=16)
CONFIG = ThrottleConfig(enable=1, th_1=100, th_2=200, th_3=300, th_crit=400, hyst=10, gap_1=3,
                        gap_2=5, supply_level=2, supply_hold=6)


def progress(message):
    print(f"[test_throttle] {message}", flush=True)


def unit(config=CONFIG):
    model = throttle.ThrottleUnit(10)
    model.configure(0, config)
    return model


def test_conversion_edges():
    # Take the code at e0 + 2, the flags at e0 + 3 and the level at e0 + 4
    model = unit()
    model.convert(10, 250)
    trace = model.trace(40)
    assert trace.changes("code", 0, 40) == [12]
    assert trace.changes("valid", 0, 40) == [12]
    assert trace.changes("stale", 0, 40) == [13]
    assert trace.level(13) == 3 and trace.level(14) == 2
    progress("conversion at e0 10 gives the code at 12 and level 2 at 14")


@pytest.mark.parametrize("toggle", [1, 0])
def test_level_at_reset_takes_no_code(toggle):
    # The toggle level at the first edge 5 is the starting copy, whatever the bus does after it
    model = throttle.ThrottleUnit(10, first_edge=5, toggle_at_reset=toggle, code_at_reset=250)
    model.configure(5, CONFIG)
    model.set_code(7, 450)
    model.set_code(12, 50)
    model.convert(30, 120)
    trace = model.trace(60)
    assert trace.changes("code", 5, 60) == [32] and trace.value("code", 32) == 120
    assert trace.changes("valid", 5, 60) == [32]
    assert all(trace.level(edge) == 3 and not trace.value("critical", edge)
               for edge in range(5, 34))
    assert trace.changes("level", 5, 60) == [34] and trace.level(34) == 1
    assert trace.status(20) == regs.THR_STATUS_RESET | regs.THR_CRIT_REQ
    progress(f"toggle {toggle} at reset: no code for codes 450 and 50 on the bus, code 120 "
             "taken at 32")


@pytest.mark.parametrize("e0,taken", [(5, None), (6, 8)])
def test_change_at_first_edges(e0, taken):
    # A change taken at the first edge is the starting copy, one edge later a conversion
    model = throttle.ThrottleUnit(10, first_edge=5, code_at_reset=250)
    model.configure(5, CONFIG)
    model.convert(e0, 120)
    trace = model.trace(40)
    assert trace.changes("valid", 5, 40) == ([taken] if taken else [])
    if taken:
        assert trace.value("code", taken) == 120 and trace.changes("level", 5, 40) == [taken + 2]
    progress(f"toggle change at e0 {e0} after the first edge 5: code taken at {taken}")


def test_flags_clear_until_first_conversion():
    # Thresholds at their reset value of zero meet the code 0 only once it is taken
    model = unit(ThrottleConfig())
    model.convert(20, 0)
    trace = model.trace(40)
    assert trace.changes("flags", 0, 40) == [23] and trace.changes("critical", 0, 40) == [23]
    assert trace.status(10) == regs.THR_STATUS_RESET
    progress("zero thresholds: flags and critical flag set at 23, after the code 0 is taken")


def test_bus_held_for_a_conversion():
    model = unit()
    model.convert(10, 250)
    with pytest.raises(ValueError):
        model.set_code(13, 100)
    model.set_code(14, 100)
    assert model.code_in(13) == 250 and model.code_in(14) == 100


def test_hysteresis_edges():
    # Walk the code across TH_1 and back past its hysteresis edge
    model = unit()
    for index, code in enumerate([99, 100, 91, 90, 89]):
        model.convert(10 + 20 * index, code)
    trace = model.trace(120)
    levels = [trace.level(14 + 20 * index) for index in range(5)]
    assert levels == [0, 1, 1, 1, 0]
    progress(f"TH_1 100, HYST 10: codes 99, 100, 91, 90, 89 give levels {levels}")


def test_supply_hold():
    # Request on at e0 + 2, off at e1 + 2 + SUPPLY_HOLD, level one edge later
    model = unit()
    model.convert(2, 50)
    model.warn(20, 1)
    model.warn(30, 0)
    trace = model.trace(60)
    assert trace.changes("supply_on", 0, 60) == [22, 32 + CONFIG.supply_hold]
    assert trace.changes("level", 7, 60) == [23, 33 + CONFIG.supply_hold]
    progress("warning from 20 to 30 asks for level 2 from 23 to 38")


def test_stale_and_critical_request():
    # Age out after 1024 * TEMP_MAX_AGE cycles and raise the critical request with it
    config = ThrottleConfig(**{**CONFIG.__dict__, "max_age": 1})
    model = unit(config)
    model.convert(2, 50)
    trace = model.trace(1100)
    assert trace.changes("stale", 0, 1100) == [5, 4 + 1024 + 1]
    assert trace.changes("crit_req", 0, 1100) == [1, 6, 1030]
    assert trace.thermal_pending(100) == 1031
    progress("code taken at 4 goes stale at 1029, thermal abort pending at 1031")


def schedule(level, patterns=2, div_sel=0, applies=True, pending=None):
    run = Globals(div_sel=div_sel, sessions=1, timeout=1000)
    session = Session(mode=MODE_BIST, domains=1, patterns=patterns, pulse_count=[1] * 8,
                      pulse_start=[0] * 8)
    spacing = throttle.Spacing(lead=10, gaps=[], tail=7)
    return throttle.schedule_run(run, [session], PARAMS, 0, spacing, level, CONFIG, applies,
                                 pending=pending, horizon=5000), run, session


@pytest.mark.parametrize("level,div_sel", [(0, 0), (1, 0), (2, 1), (1, 2)])
def test_constant_level_period(level, div_sel):
    result, run, session = schedule(lambda edge: level, div_sel=div_sel)
    div = (2, 4, 8)[div_sel]
    gap = CONFIG.gap(level)
    for load in result.sessions[0].loads:
        assert set(throttle.pulse_periods(load.pulses, load.w0)) == {div + gap}
    base, _, _ = schedule(lambda edge: 0, div_sel=div_sel)
    assert result.stop - base.stop == 3 * PARAMS["MAX_CHAIN_LEN"] * gap
    assert result.added == 3 * PARAMS["MAX_CHAIN_LEN"] * gap
    progress(f"level {level} at DIV {div}: periods of {div + gap} cycles, {result.added} added")


def test_hold_release():
    # Hold from edge 30 to R = 60, slice edge at R + 1, next pulse at R + 1 + H
    result, _, _ = schedule(lambda edge: 3 if 30 <= edge < 60 else 0)
    pulses = result.sessions[0].shift_pulses()
    assert 61 + 1 in pulses and not [edge for edge in pulses if 30 < edge < 62]
    progress(f"release at 60 gives the pulse at 62, {result.added} cycles added")


def test_not_applied_keeps_timing():
    held, _, _ = schedule(lambda edge: 3, applies=False)
    base, _, _ = schedule(lambda edge: 0)
    assert held.stop == base.stop and held.added == 0


def test_abort_in_wait_cycle():
    # Abort pending inside a held period ends the session at A + 2, stop at A + 3
    result, _, _ = schedule(lambda edge: 3 if edge >= 30 else 0, pending=50)
    assert result.cut_edge == 50 and result.session_end == 52 and result.stop == 53
    progress("abort pending at 50 in a held period ends the session at 52")


def test_refusal_codes():
    run = Globals(sessions=1, timeout=0)
    session = Session(mode=MODE_BIST, domains=1, patterns=1, pulse_count=[1] * 8,
                      pulse_start=[0] * 8)
    state = config_check.ThrottleAtStart
    assert config_check.check(run, [session], PARAMS, throttle=state(True, True, True))[0] == 29
    assert config_check.check(run, [session], PARAMS, throttle=state(True, False, True))[0] == 30
    assert config_check.check(run, [session], PARAMS, throttle=state(True, False, False))[0] == 31
    assert config_check.check(run, [session], PARAMS, throttle=state(False, True, True))[0] == 0
    topup = Session(mode=MODE_TOPUP, domains=1, patterns=1, pulse_count=[1] * 8,
                    pulse_start=[0] * 8)
    assert config_check.check(run, [topup], PARAMS, throttle=state(True, False, False))[0] == 0
    progress("codes 29, 30 and 31 in their order, none with throttling off or a top-up run")
