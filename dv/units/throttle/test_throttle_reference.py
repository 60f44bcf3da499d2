"""Throttle reference against the Event timing table"""

import pytest

from dv.units.throttle.throttle_reference import AGE_UNIT, Inputs, ThrottleReference


def run(width, cycles, base, events=()):
    """Outputs after edges 0 to cycles, with the inputs of cycle c changed by events[c]."""
    reference = ThrottleReference(width)
    trace = [reference.outputs()]
    given = base
    changes = dict(events)
    for cycle in range(cycles):
        if cycle in changes:
            given = given.copy(**changes[cycle])
        trace.append(reference.step(given))
    return trace


def first_change(trace, name, after=0):
    for edge in range(after + 1, len(trace)):
        if trace[edge][name] != trace[edge - 1][name]:
            return edge
    return None


def test_reset_values():
    trace = run(10, 4, Inputs(th_1=1023, th_2=1023, th_3=1023, th_crit=1023))
    assert trace[0] == dict(code=0, flags=0, critical=0, warn=0, supply_on=0, valid=0, stale=1,
                            level=3, crit_req=0, max_level=0, throttled=0, added=0)
    assert all(outputs == trace[0] for outputs in trace)


@pytest.mark.parametrize("width", [6, 10, 16])
def test_conversion_pipeline(width):
    """A toggle driven in cycle c is first taken at e0 = c + 1."""
    top = (1 << width) - 1
    base = Inputs(th_1=1, th_2=top, th_3=top, th_crit=top, enable=1)
    trace = run(width, 30, base, {9: dict(toggle=1, code=5)})
    e0 = 10
    assert first_change(trace, "code") == e0 + 2
    assert first_change(trace, "valid") == e0 + 2
    assert first_change(trace, "flags") == e0 + 3
    assert first_change(trace, "stale") == e0 + 3
    assert trace[1]["crit_req"] == 1
    assert first_change(trace, "crit_req", 2) == e0 + 4
    assert first_change(trace, "level") == e0 + 4
    assert trace[-1]["level"] == 1 and trace[-1]["code"] == 5


@pytest.mark.parametrize("hold", [0, 1, 5])
def test_supply_request(hold):
    base = Inputs(th_1=1023, th_2=1023, th_3=1023, th_crit=1023, supply_level=2, supply_hold=hold)
    events = {1: dict(toggle=1), 20: dict(warn=1), 40: dict(warn=0)}
    trace = run(10, 60 + hold, base, events)
    assert first_change(trace, "warn") == 22
    assert first_change(trace, "supply_on") == 23
    assert trace[24]["level"] == 2 and trace[23]["level"] == 0
    off = first_change(trace, "supply_on", 23)
    assert off == 41 + 2 + hold
    assert trace[off + 1]["level"] == 0 and trace[off]["level"] == 2


def test_supply_request_rises_again():
    """A rise first taken at e1 + HOLD keeps the request, one at e1 + HOLD + 1 drops it."""
    hold = 3
    base = Inputs(supply_level=1, supply_hold=hold)
    kept = run(10, 40, base, {4: dict(warn=1), 10: dict(warn=0), 10 + hold: dict(warn=1)})
    assert all(kept[edge]["supply_on"] for edge in range(7, 40))
    dropped = run(10, 40, base, {4: dict(warn=1), 10: dict(warn=0), 11 + hold: dict(warn=1)})
    offs = [edge for edge in range(7, 40) if not dropped[edge]["supply_on"]]
    assert offs == [11 + 2 + hold]


@pytest.mark.parametrize("age", [1, 2])
def test_stale_edge(age):
    base = Inputs(max_age=age, th_1=1023, th_2=1023, th_3=1023, th_crit=1023)
    trace = run(10, AGE_UNIT * age + 20, base, {1: dict(toggle=1)})
    taken = 4
    assert first_change(trace, "stale") == taken + 1
    assert first_change(trace, "stale", taken + 1) == taken + AGE_UNIT * age + 1
    assert first_change(trace, "level", taken + 2) == taken + AGE_UNIT * age + 2


def test_hysteresis_does_not_wrap():
    """Code and HYST at all ones against TH at all ones keep the flag set."""
    top = 63
    base = Inputs(th_1=top, th_2=top, th_3=top, th_crit=top, hyst=top)
    trace = run(6, 40, base, {1: dict(toggle=1, code=top), 20: dict(toggle=0, code=0)})
    assert trace[6]["flags"] == 7 and trace[6]["critical"] == 1
    assert trace[-1]["flags"] == 7 and trace[-1]["critical"] == 1


def test_register_write_timing():
    """A threshold written at edge 15 acts on the flags one edge later and on the level one
    more."""
    base = Inputs(th_1=10, th_2=1023, th_3=1023, th_crit=1023)
    trace = run(10, 30, base, {1: dict(toggle=1, code=20), 15: dict(th_2=20)})
    assert trace[15]["level"] == 1
    assert first_change(trace, "flags", 10) == 16
    assert first_change(trace, "level", 10) == 17 and trace[17]["level"] == 2


def test_run_counters():
    base = Inputs(enable=1, th_1=1, th_2=1023, th_3=1023, th_crit=1023)
    events = {1: dict(toggle=1, code=3), 10: dict(run_start=1), 11: dict(run_start=0, thr_run=1),
              13: dict(wait=1), 16: dict(wait=0), 20: dict(thr_run=0), 25: dict(run_start=1),
              26: dict(run_start=0)}
    trace = run(10, 30, base, events)
    assert trace[12]["max_level"] == 1
    assert first_change(trace, "throttled") == 14
    assert trace[17]["added"] == 3 and trace[25]["added"] == 3
    assert trace[26]["added"] == 0 and trace[26]["max_level"] == 0 and trace[26]["throttled"] == 0


def test_flags_clear_until_first_conversion():
    """Thresholds at their reset value of zero leave the flags clear until a code is taken."""
    trace = run(10, 20, Inputs(), {4: dict(toggle=1, code=0)})
    assert all(trace[edge]["flags"] == 0 and trace[edge]["critical"] == 0 for edge in range(8))
    assert trace[8]["flags"] == 7 and trace[8]["critical"] == 1


@pytest.mark.parametrize("toggle", [1, 0])
def test_level_at_first_edge_takes_no_code(toggle):
    """The toggle level taken at edge 1 is the starting copy, so codes that the bus carries
    after it are never taken, and the next change is taken at its e0 + 2."""
    base = Inputs(th_1=10, th_2=20, th_3=30, th_crit=40, enable=1, toggle=toggle, code=25)
    events = {1: dict(code=50), 5: dict(code=0), 19: dict(toggle=toggle ^ 1, code=15)}
    trace = run(10, 40, base, events)
    assert all(trace[edge]["valid"] == 0 and trace[edge]["code"] == 0 and trace[edge]["level"] == 3
               and trace[edge]["critical"] == 0 for edge in range(22))
    assert first_change(trace, "valid") == 22 and trace[22]["code"] == 15
    assert first_change(trace, "level") == 24 and trace[24]["level"] == 1


@pytest.mark.parametrize("toggle", [1, 0])
def test_change_at_second_edge(toggle):
    """A change first taken at edge 2 is a conversion, taken at edge 4."""
    base = Inputs(th_1=10, th_2=20, th_3=30, th_crit=40, toggle=toggle, code=45)
    trace = run(10, 20, base, {1: dict(toggle=toggle ^ 1, code=15)})
    assert first_change(trace, "valid") == 4 and trace[4]["code"] == 15
    assert trace[6]["level"] == 1


def test_copy_after_each_reset():
    """A reset clears the copy, so a toggle high through it takes no code again."""
    reference = ThrottleReference(10)
    given = Inputs(th_1=10, th_2=20, th_3=30, th_crit=40)
    for _ in range(4):
        reference.step(given)
    given = given.copy(toggle=1, code=15)
    for _ in range(8):
        outputs = reference.step(given)
    assert outputs["valid"] == 1 and outputs["code"] == 15
    reference.reset()
    given = given.copy(code=45)
    for _ in range(20):
        outputs = reference.step(given)
        assert outputs["valid"] == 0 and outputs["level"] == 3
