"""Throttle unit test"""

import cocotb
import pytest

from dv.common.runner import REPO_ROOT, run_cocotb
from dv.units.throttle.throttle_bench import CODE_HOLD, TOGGLE_SPACING, ThrottleBench, progress
from dv.units.throttle.throttle_reference import ADDED_MAX, AGE_UNIT

SEED = 20261222
RANDOM_CYCLES = 12000
RESET_ROUNDS = 12


def flag_bit(name):
    return {"th_1": 1, "th_2": 2, "th_3": 4}.get(name, 0)


def flag_of(bench, name, edge):
    if name == "th_crit":
        return bench.value_at("critical", edge)
    return int(bool(bench.value_at("flags", edge) & flag_bit(name)))


@cocotb.test()
async def reset_values(dut):
    """Reset values, the first conversion and the critical request of the enable."""
    bench = ThrottleBench(dut, SEED)
    await bench.start()
    await bench.idle(12)
    top = bench.top
    await bench.configure(th_1=top, th_2=top, th_3=top, th_crit=top)
    await bench.idle(4)
    bench.expect(bench.value_at("level", bench.cycle) == 3,
                 "the level in force is not 3 before the first conversion")

    # Enable throttling, so the stale code raises the critical request one edge later
    edge = await bench.configure(enable=1)
    await bench.idle(3)
    bench.expect(bench.changed_at("crit_req", edge - 1, 4) == edge + 1,
                 f"the critical request rose at {bench.changed_at('crit_req', edge - 1, 4)}, "
                 f"the enable changed at {edge}")

    # Take the first conversion and follow it through the pipeline
    e0 = await bench.convert(1, settle=8)
    for name, delay in (("code", 2), ("valid", 2), ("stale", 3), ("level", 4), ("crit_req", 4)):
        edge = bench.changed_at(name, e0, 8)
        bench.expect(edge == e0 + delay, f"thr_{name} changed at {edge}, e0 {e0}, "
                                         f"expected e0 + {delay}")
    edge = await bench.configure(enable=0)
    await bench.idle(4)

    # Change the toggle and raise the warning while rst_n is low
    # The toggle level at the first edge after the release takes no code, and the warning
    # rises at that edge like any other.
    for toggle in (1, 0, 1):
        await bench.reset_pulse(3, 2, toggle=toggle, warn=1)
        await bench.idle(12)
        taken = bench.changed_at("valid", 0, 12)
        bench.expect(taken is None, f"toggle {toggle} through rst_n: code taken at {taken}")
        bench.expect(bench.changed_at("supply_on", 0, 12) == 3,
                     f"warning high through rst_n: supply request on at "
                     f"{bench.changed_at('supply_on', 0, 12)}, expected 3")
        await bench.set_warn(0)
        await bench.idle(8)
    bench.finish("reset values")


@cocotb.test()
async def toggle_at_release(dut):
    """The toggle level at the first edge after rst_n is released takes no code, whatever the
    bus carries after it, and a change taken at the second edge is a conversion."""
    bench = ThrottleBench(dut, SEED + 9)
    await bench.start()
    top = bench.top
    await bench.configure(enable=1, th_1=top // 4, th_2=top // 2, th_3=top - top // 4,
                          th_crit=top - 2, hyst=2)
    cool, warm, hot, critical = 0, top // 4 + 1, top // 2 + 1, top

    # Label, toggle and code at the release, bus change and toggle change after it
    cases = (
        ("toggle high, critical code from edge 2", 1, hot, (1, critical), None),
        ("toggle high, level 0 code from edge 3", 1, critical, (2, cool), None),
        ("toggle low, critical code from edge 2", 0, hot, (1, critical), None),
        ("toggle rising at edge 1", 0, hot, None, (0, critical)),
        ("toggle falling at edge 1", 1, hot, None, (0, cool)),
        ("toggle rising at edge 2", 0, critical, None, (1, warm)),
        ("toggle falling at edge 2", 1, cool, None, (1, warm)),
    )
    for label, toggle, code, bus, change in cases:
        await release_with(bench, toggle, code)
        before = len(bench.errors)
        for cycle in range(3 * TOGGLE_SPACING):
            changes = {}
            if bus and cycle == bus[0]:
                changes.update(code=bus[1])
            if change and cycle == change[0]:
                changes.update(toggle=toggle ^ 1, code=change[1])
            await bench.tick(**changes)

        # A change at edge 2 is taken at edge 4, anything else waits for the next change
        if change and change[0] == 1:
            check_taken(bench, label, 2, change[1], 1)
        else:
            check_nothing_taken(bench, label, bench.cycle)
            e0 = await bench.convert(warm)
            check_taken(bench, f"{label}, next change", e0, warm, 1)
        found = bench.errors[before:]
        progress(f"TEMP_WIDTH {bench.width}: {label}, {len(found)} mismatches"
                 + (f", last: {found[-1]}" if found else ""))
    bench.finish("toggle at release")


async def release_with(bench, toggle, code):
    """Set the toggle and the code, leave them long enough for the change to be past, and
    pulse rst_n."""
    if bench.given.toggle != toggle:
        await bench.convert(code)
    else:
        await bench.idle(max(CODE_HOLD - (bench.cycle - bench.last_toggle), 0))
        await bench.tick(code=code)
    await bench.idle(TOGGLE_SPACING)
    await bench.reset_pulse(3, 2)


def check_nothing_taken(bench, label, last_edge):
    """No code, flag or level from edge 1 to last_edge, as after rst_n."""
    for edge in range(1, last_edge + 1):
        seen = {name: bench.value_at(name, edge) for name in ("valid", "code", "level",
                                                               "critical", "flags")}
        if not bench.expect(seen == dict(valid=0, code=0, level=3, critical=0, flags=0),
                            f"{label}: edge {edge} shows {seen}, expected no code taken"):
            return


def check_taken(bench, label, e0, code, level):
    """The code taken at e0 + 2 and the level that it gives in force at e0 + 4."""
    taken = bench.changed_at("valid", 0, e0 + 2 * TOGGLE_SPACING)
    got = bench.value_at("code", e0 + 2)
    bench.expect(taken == e0 + 2 and got == code,
                 f"{label}: e0 {e0}, valid set at {taken} and code {got:#x} at {e0 + 2}, "
                 f"expected code {code:#x} taken at {e0 + 2}")
    changed = bench.changed_at("level", 0, e0 + 2 * TOGGLE_SPACING)
    bench.expect(changed == e0 + 4 and bench.value_at("level", changed) == level,
                 f"{label}: e0 {e0}, level changed at {changed}, expected {level} at {e0 + 4}")


@cocotb.test()
async def threshold_edges(dut):
    """Codes at TH, TH - 1, and with code + HYST at TH and TH - 1, for HYST zero, one, a
    middle value and all ones, thresholds out of order, at zero and at all ones."""
    bench = ThrottleBench(dut, SEED + 1)
    await bench.start()
    top = bench.top
    middle = top // 2
    layouts = [
        dict(th_1=middle - 9, th_2=middle, th_3=middle + 9, th_crit=top - 2),
        dict(th_1=middle + 9, th_2=middle - 9, th_3=middle, th_crit=middle + 3),
        dict(th_1=0, th_2=top, th_3=middle, th_crit=top),
        dict(th_1=top, th_2=1, th_3=0, th_crit=0),
    ]
    for layout in layouts:
        for hyst in (0, 1, 3, top):
            await bench.configure(hyst=hyst, **layout)
            for name in ("th_1", "th_2", "th_3", "th_crit"):
                threshold = layout[name]
                codes = [threshold, threshold - 1, threshold, threshold - 1, threshold - hyst,
                         threshold - hyst - 1, threshold, top, 0, threshold + 1,
                         threshold - hyst - 1]
                for code in codes:
                    if 0 <= code <= top:
                        e0 = await bench.convert(code, settle=4)
                        await bench.idle(4)
                        check_flag(bench, name, code, threshold, hyst, e0)
        progress(f"TEMP_WIDTH {bench.width}: thresholds {layout} done")

    # Every boundary relation must have been met at both ends of HYST
    for relation in ("code = TH", "code = TH - 1", "code + HYST = TH", "code + HYST = TH - 1",
                     "all ones", "zero"):
        for kind in ("zero", "max", "mid"):
            if relation.startswith("code + HYST") and kind == "max":
                continue
            bench.expect(bench.boundaries[(relation, kind)] > 0,
                         f"{relation} with HYST {kind} was never met")
    bench.finish("threshold edges")


def check_flag(bench, name, code, threshold, hyst, e0):
    """The flag at e0 + 3 against the rule of Levels, from its value before."""
    before = flag_of(bench, name, e0 + 2)
    after = flag_of(bench, name, e0 + 3)
    if code >= threshold:
        expected = 1
    elif code + hyst < threshold:
        expected = 0
    else:
        expected = before
    bench.expect(after == expected,
                 f"{name} {threshold:#x}, HYST {hyst:#x}: code {code:#x} left the flag at "
                 f"{after}, expected {expected} (was {before})")


@cocotb.test()
async def stale_timing(dut):
    """TEMP_MAX_AGE 0, 1 and small, a conversion just before and just after the limit, and
    writes of TEMP_MAX_AGE over an old code."""
    bench = ThrottleBench(dut, SEED + 2)
    await bench.start()
    await bench.configure(th_1=bench.top, th_2=bench.top, th_3=bench.top, th_crit=bench.top)

    # Never stale with TEMP_MAX_AGE 0
    e0 = await bench.convert(5)
    await bench.idle(3 * AGE_UNIT)
    bench.expect(bench.value_at("stale", bench.cycle) == 0, "stale with TEMP_MAX_AGE 0")

    for age in (1, 2, 3):
        await bench.configure(max_age=age)
        e0 = await bench.convert(age)
        taken = e0 + 2
        limit = taken + AGE_UNIT * age + 1
        await bench.idle(limit + 3 - bench.cycle)
        edge = bench.rose_at("stale", taken + 1, AGE_UNIT * age + 4)
        bench.expect(edge == limit, f"TEMP_MAX_AGE {age}: stale set at {edge}, code taken at "
                                    f"{taken}, expected {limit}")
        edge = bench.changed_at("level", taken + 4, AGE_UNIT * age + 4)
        bench.expect(edge == limit + 1 and bench.value_at("level", edge) == 3,
                     f"TEMP_MAX_AGE {age}: level changed at {edge}, expected 3 from {limit + 1}")

        # A code taken at the last edge before the limit keeps it fresh
        e0 = await bench.convert(age + 1, settle=1)
        taken = e0 + 2
        limit = taken + AGE_UNIT * age + 1
        await bench.idle(limit - 4 - bench.cycle)
        e0 = await bench.convert(age + 2, settle=1)
        await bench.idle(8)
        bench.expect(e0 + 2 == limit - 1, f"conversion taken at {e0 + 2}, planned {limit - 1}")
        bench.expect(not any(bench.value_at("stale", edge) for edge in range(taken + 1, e0 + 8)),
                     f"TEMP_MAX_AGE {age}: stale between {taken} and {e0 + 8} although a code "
                     f"was taken at {e0 + 2}")

        # A code taken at the limit leaves stale set for one cycle
        taken = e0 + 2
        limit = taken + AGE_UNIT * age + 1
        await bench.idle(limit - 3 - bench.cycle)
        e0 = await bench.convert(age + 3, settle=8)
        stale_edges = [edge for edge in range(taken + 1, e0 + 8) if bench.value_at("stale", edge)]
        bench.expect(stale_edges == [limit], f"TEMP_MAX_AGE {age}: stale at {stale_edges}, "
                                             f"expected [{limit}]")
        progress(f"TEMP_MAX_AGE {age}: stale edges checked")

    # TEMP_MAX_AGE written over a code 2100 cycles old
    await bench.configure(max_age=0)
    e0 = await bench.convert(9)
    await bench.idle(2100)
    for age, stale in ((2, 1), (3, 0), (2, 1), (0, 0)):
        edge = await bench.configure(max_age=age)
        await bench.idle(3)
        bench.expect(bench.value_at("stale", edge + 1) == stale and
                     bench.value_at("stale", edge) != stale,
                     f"TEMP_MAX_AGE written to {age} at {edge}: stale {bench.value_at('stale', edge)}"
                     f" then {bench.value_at('stale', edge + 1)}, expected {stale} from {edge + 1}")
    bench.finish("stale timing")


@cocotb.test()
async def supply_hold(dut):
    """SUPPLY_HOLD 0, 1 and n, the warning rising again inside the hold and at its end, and
    every SUPPLY_LEVEL against the temperature level."""
    bench = ThrottleBench(dut, SEED + 3)
    await bench.start()
    top = bench.top
    await bench.configure(th_1=top // 4, th_2=top // 2, th_3=top - 8, th_crit=top)
    await bench.convert(top // 2)
    for hold in (0, 1, 2, 7, 300):
        await bench.configure(supply_hold=hold)
        for supply_level in (0, 1, 2, 3):
            await bench.configure(supply_level=supply_level)
            e0 = await bench.set_warn(1)
            await bench.idle(4)
            edge = bench.changed_at("supply_on", e0, 4)
            bench.expect(edge == e0 + 2, f"supply request on at {edge}, e0 {e0}")
            e1 = await bench.set_warn(0)
            await bench.idle(hold + 5)
            edge = bench.changed_at("supply_on", e1, hold + 5)
            bench.expect(edge == e1 + 2 + hold, f"SUPPLY_HOLD {hold}: supply request off at "
                                                f"{edge}, e1 {e1}, expected {e1 + 2 + hold}")

        # A rise taken at e1 + HOLD keeps the request on, one edge later it drops for a cycle
        for gap, drops in ((hold, False), (hold + 1, True)):
            await bench.set_warn(1)
            await bench.idle(2)
            e1 = await bench.set_warn(0)
            while bench.cycle + 1 < e1 + max(gap, 2):
                await bench.tick()
            e0 = await bench.set_warn(1)
            await bench.idle(6)
            offs = [edge for edge in range(e1, e0 + 6) if not bench.value_at("supply_on", edge)]
            if e0 - e1 == gap:
                bench.expect(bool(offs) == drops, f"SUPPLY_HOLD {hold}: warning fell at {e1} and "
                                                  f"rose at {e0}, request off at {offs}")
            await bench.set_warn(0)
            await bench.idle(hold + 4)
        progress(f"SUPPLY_HOLD {hold}: request edges checked")

    # The longest hold
    if bench.width == 16:
        await bench.configure(supply_hold=0xFFFF)
        await bench.set_warn(1)
        await bench.idle(3)
        e1 = await bench.set_warn(0)
        await bench.idle(0xFFFF + 4)
        edge = bench.changed_at("supply_on", e1, 0xFFFF + 4)
        bench.expect(edge == e1 + 2 + 0xFFFF, f"SUPPLY_HOLD 0xFFFF: off at {edge}, e1 {e1}")
    bench.finish("supply hold")


@cocotb.test()
async def register_writes(dut):
    """Writes of the thresholds, HYST, SUPPLY_LEVEL and the enable while idle."""
    bench = ThrottleBench(dut, SEED + 4)
    await bench.start()
    top = bench.top
    await bench.configure(th_1=top // 4, th_2=top // 2, th_3=top - 8, th_crit=top)
    await bench.convert(top // 2 + 1)
    await bench.idle(4)
    for fields, flag_name, level in (
            (dict(th_2=top // 2 + 2), "flags", 1),
            (dict(th_2=top // 2), "flags", 2),
            (dict(th_3=top // 4), "flags", 3),
            (dict(th_3=top - 8), "flags", 2),
            (dict(th_crit=3), "critical", 3),
            (dict(hyst=top), "critical", 3),
            (dict(th_crit=top), "critical", 3),
            (dict(hyst=0), "critical", 2),
            (dict(th_crit=top // 2 + 1), "critical", 3),
            (dict(th_crit=top), "critical", 2)):
        edge = await bench.configure(**fields)
        await bench.idle(4)
        changed = bench.changed_at(flag_name, edge - 1, 4)
        if changed is not None:
            bench.expect(changed == edge + 1, f"{fields}: thr_{flag_name} changed at {changed}, "
                                              f"written at {edge}")
        bench.expect(bench.value_at("level", edge + 2) == level,
                     f"{fields}: level {bench.value_at('level', edge + 2)} at {edge + 2}, "
                     f"expected {level}")
        bench.expect(bench.value_at("level", edge + 1) == bench.value_at("level", edge),
                     f"{fields}: the level changed one edge after the write")

    # SUPPLY_LEVEL while the request is on
    await bench.set_warn(1)
    await bench.idle(4)
    for supply_level, level in ((3, 3), (1, 2), (0, 2), (3, 3)):
        edge = await bench.configure(supply_level=supply_level)
        await bench.idle(3)
        bench.expect(bench.value_at("level", edge + 2) == level
                     and bench.value_at("level", edge + 1) == bench.value_at("level", edge),
                     f"SUPPLY_LEVEL {supply_level} at {edge}: levels "
                     f"{[bench.value_at('level', e) for e in range(edge, edge + 3)]}")

    # The enable gates the critical request only
    await bench.configure(th_crit=3)
    await bench.idle(3)
    for enable in (1, 0, 1, 0):
        edge = await bench.configure(enable=enable)
        await bench.idle(2)
        bench.expect(bench.changed_at("crit_req", edge - 1, 3) == edge + 1,
                     f"enable {enable} at {edge}: critical request changed at "
                     f"{bench.changed_at('crit_req', edge - 1, 3)}")
        bench.expect(bench.value_at("level", edge + 1) == 3, "the enable changed the level")
    bench.finish("register writes")


@cocotb.test()
async def run_counters(dut):
    """THR_RUN and THR_ADDED over throttled runs, runs without throttling and a START that
    clears them."""
    bench = ThrottleBench(dut, SEED + 5)
    await bench.start()
    top = bench.top
    await bench.configure(enable=1, th_1=top // 4, th_2=top // 2, th_3=top - 8, th_crit=top,
                          supply_level=2)
    await bench.convert(top // 4)
    await bench.idle(4)

    async def run(length, wait_every, applies=True, events=()):
        bench.in_run = False
        await bench.tick(run_start=1)
        bench.in_run = True
        await bench.idle(2)
        for index in range(length):
            wait = int(applies and wait_every and index % wait_every == 0)
            for at, action in events:
                if at == index:
                    await action()
            await bench.tick(thr_run=int(applies), wait=wait)
        await bench.tick(thr_run=0, wait=0)
        await bench.idle(3)
        bench.in_run = False

    # A throttled run with levels 1, 2 and 3 in it
    async def hotter():
        await bench.convert(top // 2, settle=1)

    async def warn_on():
        await bench.set_warn(1)

    async def warn_off():
        await bench.set_warn(0)

    await run(200, 3, events=((40, hotter), (120, warn_on), (150, warn_off)))
    bench.expect(bench.value_at("max_level", bench.cycle) == 2, "highest level after the first run")
    bench.expect(bench.value_at("throttled", bench.cycle) == 1, "throttled bit after the first run")
    await run(50, 0)
    bench.expect(bench.value_at("throttled", bench.cycle) == 0 and
                 bench.value_at("added", bench.cycle) == 0,
                 "a run without wait cycles kept the counters of the run before")

    # A run to which throttling does not apply, hot and stale throughout
    await bench.convert(top - 4)
    await run(100, 2, applies=False)
    bench.expect(bench.value_at("max_level", bench.cycle) == 0,
                 "highest level set in a run to which throttling does not apply")

    # Long runs of wait cycles
    await bench.convert(top // 4)
    await run(3000, 1)
    await run(500, 7)
    edge = bench.cycle + 1
    await bench.tick(run_start=1)
    bench.expect(bench.value_at("added", edge) == 0 and bench.value_at("max_level", edge) == 0,
                 "START did not clear the counters")
    await bench.idle(4)
    bench.finish("run counters")


@cocotb.test()
async def added_saturation(dut):
    """THR_ADDED up to 0xFFFFFFFF and held there, and cleared by START from there. The counter
    is loaded a few counts short of its end, because no simulation reaches 2**32 wait cycles."""
    bench = ThrottleBench(dut, SEED + 8)
    await bench.start()
    top = bench.top
    await bench.configure(enable=1, th_1=top // 4, th_2=top // 2, th_3=top - 8, th_crit=top)
    await bench.convert(top // 4)
    await bench.idle(4)

    # Count up to the end of the counter in a throttled run
    await bench.tick(run_start=1)
    bench.in_run = True
    await bench.tick(thr_run=1)
    bench.load_added(ADDED_MAX - 6)
    await bench.idle(4, thr_run=1, wait=1)
    await bench.idle(2, thr_run=1, wait=0)
    await bench.idle(10, thr_run=1, wait=1)
    edges = [edge for edge in range(bench.cycle - 16, bench.cycle + 1)
             if bench.value_at("added", edge) == ADDED_MAX]
    bench.expect(len(edges) == 9 and edges[-1] == bench.cycle,
                 f"THR_ADDED at {ADDED_MAX:#x} after edges {edges}, expected the last 9")
    await bench.idle(2, thr_run=0, wait=0)
    bench.in_run = False
    progress(f"TEMP_WIDTH {bench.width}: THR_ADDED held at {ADDED_MAX:#x}")

    # START clears the saturated counter
    edge = bench.cycle + 1
    await bench.tick(run_start=1)
    bench.expect(bench.value_at("added", edge - 1) == ADDED_MAX
                 and bench.value_at("added", edge) == 0,
                 "START did not clear the saturated THR_ADDED")
    await bench.idle(3)
    bench.finish("THR_ADDED saturation")


@cocotb.test()
async def reset_mid_traffic(dut):
    """rst_n at random points of random traffic, runs included."""
    bench = ThrottleBench(dut, SEED + 6)
    await bench.start()
    for round_index in range(RESET_ROUNDS):
        await random_traffic(bench, bench.rng.randrange(50, 1500))
        await bench.reset_pulse(bench.rng.randrange(1, 5), bench.rng.choice([0.5, 2, 4.5]),
                                toggle=bench.rng.randrange(2), warn=bench.rng.randrange(2))
        bench.given = bench.given.copy(run_start=0, thr_run=0, wait=0)
        bench.drive(bench.given)
    await random_traffic(bench, 500)
    bench.finish(f"{RESET_ROUNDS} resets in random traffic")


@cocotb.test()
async def random_stimulus(dut):
    """Random conversions, warnings, configurations and runs."""
    bench = ThrottleBench(dut, SEED + 7)
    await bench.start()
    await random_traffic(bench, RANDOM_CYCLES)
    bench.finish("random traffic")


async def random_traffic(bench, cycles):
    """Random stimulus that keeps the sensor rules and writes the configuration only while
    no run is in progress."""
    rng = bench.rng
    end = bench.cycle + cycles
    run_left = 0
    wait_chance = 0.0
    while bench.cycle < end:
        changes = {}

        # Sensor and supply monitor
        if bench.cycle - bench.last_toggle >= 8 and rng.random() < 0.08:
            changes.update(toggle=bench.given.toggle ^ 1, code=bench.random_code())
        elif bench.cycle - bench.last_toggle >= 4 and rng.random() < 0.05:
            changes.update(code=rng.randrange(bench.top + 1))
        if bench.cycle - bench.last_warn >= 2 and rng.random() < 0.03:
            changes.update(warn=bench.given.warn ^ 1)

        # Runs, and configuration between them
        if run_left:
            run_left -= 1
            applies = bench.given.enable and bench.given.thr_run
            changes.update(wait=int(applies and rng.random() < wait_chance))
            if run_left == 0:
                changes.update(thr_run=0, wait=0)
        elif bench.in_run:
            bench.in_run = False
        elif rng.random() < 0.01:
            changes.update(run_start=1)
            run_left = rng.randrange(20, 400)
            wait_chance = rng.choice([0.0, 0.2, 0.7, 1.0])
            bench.in_run = True
            await bench.tick(**changes)
            changes = {"thr_run": int(bench.given.enable and rng.random() < 0.8)}
        elif rng.random() < 0.02:
            changes.update(bench.random_thresholds())
        elif rng.random() < 0.01:
            changes.update(enable=rng.randrange(2), supply_level=rng.randrange(4),
                           max_age=rng.choice([0, 0, 1, 2]))
        elif rng.random() < 0.01 and bench.supply_quiet(bench.given.copy(**changes)):
            changes.update(supply_hold=rng.choice([0, 1, 2, rng.randrange(64)]))
        await bench.tick(**changes)
    bench.given = bench.given.copy(thr_run=0, wait=0)
    await bench.tick()
    bench.in_run = False


# Builds

SOURCES = [
    REPO_ROOT / "rtl" / "tech" / "bdf_sync.v",
    REPO_ROOT / "rtl" / "bdf_throttle.v",
    REPO_ROOT / "dv" / "units" / "throttle" / "tb_throttle.v",
]


@pytest.mark.parametrize("width", [6, 16])
def test_bdf_throttle(width):
    run_cocotb(
        "tb_throttle",
        SOURCES,
        __name__,
        includes=[REPO_ROOT / "rtl" / "include"],
        parameters={"TEMP_WIDTH": width},
        build_name=f"tb_throttle_{width}",
    )
