# Shift toggle of the reference CUT

import argparse
import json
import time

import numpy as np

from dv.common.runner import UNOPTIMIZED_BUILD_ARGS, run_cocotb
from dv.model import cut_sim, regs
from dv.targets import reference as ref
from dv.top.builds import BUILDS, TOPLEVEL, X_HELD

PATTERNS = 32
RESEED = 8
TOGGLE_TARGET = 0.25
TARGET_FILL = 4
FILL_SETTINGS = (0, 1, 2, 3, 4)

# The X sources hold one value, so the X cells capture the same bits in RTL and in kyupy
X_SRC_VALUE = 0xA5

BUILD_NAME = "reference_cut"

# Throttled runs at the target fill, one per level in force, set by SUPPLY_LEVEL with
# mon_vdd_warn held high. The level 3 run holds for HOLD_CYCLES after START and is then
# released by a fall of the warning, so that it ends and its signature can be checked.
THROTTLE_LEVELS = (0, 1, 2, 3)
THROTTLE_GAPS = {1: 2, 2: 6}
HOLD_CYCLES = 2048
THROTTLE_TIMEOUT_UNITS = 0xFFFF

# Throttle window
THR_CTRL = 0x7400
THR_TH_LOW = 0x7404
THR_TH_HIGH = 0x7408
THR_HOLD = 0x740C
THR_ENABLE = 1 << 0
THR_SUPPLY_LEVEL_LSB = 4
THR_GAP_1_LSB = 8
THR_GAP_2_LSB = 16


def log(message):
    ref.log("toggle", message)


def chain_toggles(responses, slices):
    """Cell toggles of one chain over whole loads.

    responses is [loads, l], the chain state before each load (cell 0 first), and slices
    is [loads, L], the bit entering the head on each shift pulse. Reading the chain from
    its tail and then the incoming bits gives one stream per load. Cell i holds stream
    bit l - 1 - i + t after t pulses, so pulse t changes as many cells as there are
    unequal neighbours among stream bits t to t + l. Neighbour pair k is inside that span
    for every pulse t from max(0, k - l + 1) to min(k, L - 1).
    """
    length = responses.shape[1]
    shifts = slices.shape[1]
    stream = np.concatenate([responses[:, ::-1], slices], axis=1)
    unequal = stream[:, :-1] != stream[:, 1:]
    k = np.arange(length + shifts - 1)
    weight = np.minimum(k, shifts - 1) - np.maximum(0, k - length + 1) + 1
    return int((unequal.astype(np.int64) @ weight).sum())


def model_toggles(reference, s):
    """Shift toggles, shift pulses and signature of one session, from the model and kyupy."""
    outcome = reference.model.simulate_session(0, reference.globals(), s, reference.cut,
                                               compare=False, keep_trace=True)
    trace = outcome.trace
    model = reference.model
    loads = s.patterns + 1
    total = 0
    for chain, length in enumerate(model.chain_lengths):
        first = model.offsets[chain]

        # The chains start from zero, because the CUT is held in reset until test entry
        responses = np.zeros((loads, length), dtype=np.uint8)
        responses[1:] = trace.captured[:, first:first + length]
        if (responses == cut_sim.X).any():
            raise RuntimeError(f"chain {chain} captured X with x_src fixed")
        total += chain_toggles(responses, trace.load_slices[:, :, chain])
    return total, loads * model.length, outcome.signatures[0]


def plan_runs(reference):
    """Register writes and model figures of one run per fill setting."""
    runs = []
    for fill in FILL_SETTINGS:
        started = time.time()
        s = ref.session(PATTERNS, RESEED, fill=fill)
        toggles, pulses, signature = model_toggles(reference, s)
        run = reference.globals()
        run.goldens = [signature]
        writes = regs.global_writes(run, reference.params) + \
            regs.session_writes(s, 0, reference.params)
        runs.append(dict(fill=fill, writes=writes, model_toggles=toggles, model_pulses=pulses,
                         signature=signature))
        log(f"model, fill {ref.FILL_NAMES[fill]}: {toggles / (pulses * reference.model.num_cells):.2%} "
            f"({toggles} toggles over {pulses} pulses), {time.time() - started:.1f} s")
    return runs


def throttle_writes(level):
    """Throttle configuration of a run held at one level by the supply request.

    Every threshold is all ones, so the code 0 that the bench converts sets no flag.
    """
    ctrl = (THR_ENABLE | level << THR_SUPPLY_LEVEL_LSB | THROTTLE_GAPS[1] << THR_GAP_1_LSB
            | THROTTLE_GAPS[2] << THR_GAP_2_LSB)
    return [(THR_TH_LOW, 0xFFFFFFFF), (THR_TH_HIGH, 0xFFFFFFFF), (THR_HOLD, 0), (THR_CTRL, ctrl)]


def plan_throttle_runs(reference, runs):
    """Register writes of one run per throttle level at the target fill."""
    target = next(run for run in runs if run["fill"] == TARGET_FILL)
    s = ref.session(PATTERNS, RESEED, fill=TARGET_FILL)
    run = reference.globals()
    run.goldens = [target["signature"]]
    run.timeout = THROTTLE_TIMEOUT_UNITS
    writes = regs.global_writes(run, reference.params) + \
        regs.session_writes(s, 0, reference.params)
    return [dict(target, level=level, writes=throttle_writes(level) + writes,
                 hold_cycles=HOLD_CYCLES if level == 3 else 0)
            for level in THROTTLE_LEVELS]


def simulate(reference, runs, work):
    """Run every fill setting and throttle level in one Verilator simulation and return the
    counts."""
    plan_path = work / "toggle_plan.json"
    results_path = work / "toggle_rtl.json"
    results_path.unlink(missing_ok=True)
    slowest = 2 + max(THROTTLE_GAPS.values())
    period = ref.REFERENCE_PARAMS["MAX_CHAIN_LEN"] * slowest + 16
    plan = dict(x_src=X_SRC_VALUE, cycle_limit=4 * (PATTERNS + 1) * period + HOLD_CYCLES + 4096,
                runs=[dict(fill=r["fill"], writes=r["writes"], level=r.get("level"),
                           hold_cycles=r.get("hold_cycles", 0)) for r in runs])
    plan_path.write_text(json.dumps(plan))

    # Build the top-level testbench with the reference CUT, its toggle counters on
    build = BUILDS[BUILD_NAME]
    sources, includes, _ = build.sources()
    parameters = dict(build.hdl_parameters(), X_MODE=X_HELD, X_SEED=X_SRC_VALUE, COUNT_TOGGLES=1)
    if any(parameters[name] != value for name, value in ref.REFERENCE_PARAMS.items()):
        raise RuntimeError(f"the {BUILD_NAME} build is not the reference configuration")

    # Compile without C++ optimization, because the run is short
    run_cocotb(TOPLEVEL, sources, "dv.targets.toggle_tests", includes=includes,
               parameters=parameters, defines=build.defines(), build_name=f"{TOPLEVEL}_toggle",
               build_args=list(build.build_args) + list(UNOPTIMIZED_BUILD_ARGS),
               plusargs=[f"+bdf_toggle_plan={plan_path}", f"+bdf_toggle_results={results_path}"])
    if not results_path.exists():
        raise RuntimeError("the simulation wrote no toggle results")
    return json.loads(results_path.read_text())


def measure():
    """Toggle figures of every fill setting, from RTL and from the model."""
    started = time.time()
    reference = ref.Reference(x_src=X_SRC_VALUE, batch=64, tag="toggle")
    runs = plan_runs(reference)
    throttled = plan_throttle_runs(reference, runs)
    work = cut_sim.build_dir() / "targets"
    work.mkdir(parents=True, exist_ok=True)
    log(f"simulating {len(runs)} fill runs and {len(throttled)} throttled runs of {PATTERNS} "
        "patterns in Verilator")
    begun = time.time()
    counted = simulate(reference, runs + throttled, work)
    simulation_seconds = time.time() - begun
    if len(counted) != len(runs) + len(throttled):
        raise RuntimeError(f"the simulation finished {len(counted)} of "
                           f"{len(runs) + len(throttled)} runs")

    cells = reference.model.num_cells
    levels = []
    for run, rtl in zip(throttled, counted[len(runs):]):
        record = regs.ResultRecord.from_words(rtl["record"])
        levels.append(dict(
            level=run["level"], gap=THROTTLE_GAPS.get(run["level"], 0),
            per_shift=rtl["toggles"] / (cells * rtl["pulses"]) if rtl["pulses"] else float("nan"),
            per_clk=rtl["toggles"] / (cells * rtl["cycles"]) if rtl["cycles"] else float("nan"),
            held_per_clk=(rtl["hold_toggles"] / (cells * rtl["hold_cycles"])
                          if rtl["hold_cycles"] else None),
            rtl_toggles=rtl["toggles"], model_toggles=run["model_toggles"],
            rtl_pulses=rtl["pulses"], model_pulses=run["model_pulses"],
            bad_pulses=rtl["bad_pulses"], cycles=rtl["cycles"], added=rtl["added"],
            max_level=rtl["max_level"], hold_pulses=rtl["hold_pulses"],
            hold_cycles=rtl["hold_cycles"],
            signature=record.last_signature, model_signature=run["signature"],
            failed=bool(rtl["sticky"] & regs.STICKY_FAIL), ran=record.ran))
    counted = counted[:len(runs)]
    rows = []
    for run, rtl in zip(runs, counted):
        record = regs.ResultRecord.from_words(rtl["record"])
        rows.append(dict(
            fill=run["fill"], name=ref.FILL_NAMES[run["fill"]],
            rtl=rtl["toggles"] / (cells * rtl["pulses"]) if rtl["pulses"] else float("nan"),
            model=run["model_toggles"] / (cells * run["model_pulses"]),
            rtl_toggles=rtl["toggles"], model_toggles=run["model_toggles"],
            rtl_pulses=rtl["pulses"], model_pulses=run["model_pulses"],
            bad_pulses=rtl["bad_pulses"],
            signature=record.last_signature, model_signature=run["signature"],
            failed=bool(rtl["sticky"] & regs.STICKY_FAIL), ran=record.ran))
    return dict(rows=rows, levels=levels, cells=cells, patterns=PATTERNS, reseed=RESEED,
                chain_length=reference.model.length,
                masked_fraction=reference.masked_fraction(), masked_chains=reference.masked_chains,
                simulation_seconds=simulation_seconds, seconds=time.time() - started)


def target_row(measurement):
    return next(row for row in measurement["rows"] if row["fill"] == TARGET_FILL)


def problems(measurement):
    """Ways in which a run disagrees with the model or cannot be counted."""
    found = []
    for row in measurement["rows"]:
        name = f"fill {row['name']}"
        if row["rtl_pulses"] != row["model_pulses"]:
            found.append(f"{name}: {row['rtl_pulses']} shift pulses counted, "
                         f"{row['model_pulses']} expected")
        if row["bad_pulses"]:
            found.append(f"{name}: {row['bad_pulses']} shift pulses with the scan enables apart")
        if row["rtl_toggles"] != row["model_toggles"]:
            found.append(f"{name}: {row['rtl_toggles']} toggles in RTL, {row['model_toggles']} "
                         f"in the model ({row['rtl']:.3%} against {row['model']:.3%})")
        if row["signature"] != row["model_signature"] or row["failed"] or not row["ran"]:
            found.append(f"{name}: signature {row['signature']:#010x} against model "
                         f"{row['model_signature']:#010x}, fail {row['failed']}, ran {row['ran']}")
    return found


def throttle_problems(measurement):
    """Ways in which a throttled run disagrees with the model or the run length rule.

    Throttling changes only when shift pulses happen, so every level must give the pulses,
    toggles and signature of the model. Each wait cycle lengthens the run by one cycle, so
    the run is longer than at level 0 by exactly THR_ADDED, which at level 1 or 2 is
    (N + 1) * L * GAP_k.
    """
    found = []
    levels = {row["level"]: row for row in measurement["levels"]}
    if sorted(levels) != list(THROTTLE_LEVELS):
        return [f"throttled runs at levels {sorted(levels)}, expected {list(THROTTLE_LEVELS)}"]
    base = levels[0]["cycles"]
    loads = measurement["patterns"] + 1
    for level, row in sorted(levels.items()):
        name = f"level {level}"
        if row["rtl_pulses"] != row["model_pulses"] or row["bad_pulses"]:
            found.append(f"{name}: {row['rtl_pulses']} shift pulses counted, {row['bad_pulses']} "
                         f"with the scan enables apart, {row['model_pulses']} expected")
        if row["rtl_toggles"] != row["model_toggles"]:
            found.append(f"{name}: {row['rtl_toggles']} toggles in RTL, {row['model_toggles']} "
                         "in the model")
        if row["signature"] != row["model_signature"] or row["failed"] or not row["ran"]:
            found.append(f"{name}: signature {row['signature']:#010x} against model "
                         f"{row['model_signature']:#010x}, fail {row['failed']}, ran {row['ran']}")
        if row["max_level"] != level:
            found.append(f"{name}: THR_RUN gives highest level {row['max_level']}")
        if row["cycles"] - base != row["added"]:
            found.append(f"{name}: run of {row['cycles']} cycles, {row['cycles'] - base} more "
                         f"than at level 0, THR_ADDED {row['added']}")
        expected = loads * measurement["chain_length"] * row["gap"]
        if level < 3 and row["added"] != expected:
            found.append(f"{name}: THR_ADDED {row['added']}, expected {expected}")
        if level == 3 and (row["hold_pulses"] > 1 or row["added"] < row["hold_cycles"] // 2):
            found.append(f"{name}: {row['hold_pulses']} shift pulses in the first "
                         f"{row['hold_cycles']} cycles of the hold, THR_ADDED {row['added']}")
    return found


def report(measurement):
    m = measurement
    program = ref.HEADLINE_PROGRAM
    lines = [
        "Reference CUT shift toggle",
        "",
        f"Sessions        {m['patterns']} patterns each ({m['patterns'] + 1} loads), reseed every "
        f"{m['reseed']}, {program} program {ref.slots_text(program)}, test points "
        f"{ref.HEADLINE_TEST_POINTS}, DIV 2",
        f"Counted         cells that change on every shift pulse of every load and unload, "
        f"over {m['cells']} cells",
        f"Static mask     chains {', '.join(str(c) for c in m['masked_chains'])}, "
        f"{m['masked_fraction']:.2%} of cells (shifted and counted as usual)",
        f"X sources       held at {X_SRC_VALUE:#04x} in RTL and in the model",
        "",
        f"{'Fill':<8} {'RTL':>8} {'Model':>8} {'RTL count':>10} {'Model count':>12} "
        f"{'Pulses':>7} {'Signature':>10}",
    ]
    for row in m["rows"]:
        signature = "match" if row["signature"] == row["model_signature"] and not row["failed"] \
            else "DIFFER"
        lines.append(f"{row['name']:<8} {row['rtl']:8.3%} {row['model']:8.3%} "
                     f"{row['rtl_toggles']:>10} {row['model_toggles']:>12} {row['rtl_pulses']:>7} "
                     f"{signature:>10}")
    target = target_row(m)
    verdict = "met" if target["rtl"] <= TOGGLE_TARGET else "MISSED"
    found = problems(m) + throttle_problems(m)
    lines += [
        "",
        f"Target          {target['rtl']:.2%} at fill {target['name']} against at most "
        f"{TOGGLE_TARGET:.0%}: {verdict}",
        "Cross-check     " + ("RTL and model counts are equal, signatures match" if not found
                                 else "FINDINGS"),
    ]
    lines += [f"                {problem}" for problem in found]
    lines += [
        "",
        f"Throttled runs at fill {ref.FILL_NAMES[TARGET_FILL]}, level set by SUPPLY_LEVEL with "
        f"mon_vdd_warn high, GAP_1 {THROTTLE_GAPS[1]}, GAP_2 {THROTTLE_GAPS[2]}",
        f"{'Level':<6} {'Gap':>4} {'Per shift':>10} {'Per clk':>9} {'Cycles':>8} "
        f"{'THR_ADDED':>10} {'Signature':>10}",
    ]
    for row in m["levels"]:
        signature = "match" if row["signature"] == row["model_signature"] and not row["failed"] \
            else "DIFFER"
        lines.append(f"{row['level']:<6} {row['gap']:>4} {row['per_shift']:10.3%} "
                     f"{row['per_clk']:9.3%} {row['cycles']:>8} {row['added']:>10} "
                     f"{signature:>10}")
    for row in m["levels"]:
        if row["held_per_clk"] is not None:
            lines.append(f"Level 3 held    {row['held_per_clk']:.3%} per clk cycle over the first "
                         f"{row['hold_cycles']} cycles after START ({row['hold_pulses']} shift "
                         "pulses), then released by the warning")
    lines.append(f"Run time        {m['seconds']:.0f} s, of which {m['simulation_seconds']:.0f} s "
                 f"Verilator build and simulation")
    return "\n".join(lines) + "\n"


def output_path():
    return cut_sim.build_dir() / "targets" / "toggle.txt"


def main(argv=None):
    argparse.ArgumentParser(description="Shift toggle of the reference CUT at every fill "
                                        "setting, in RTL simulation and in the model").parse_args(argv)
    measurement = measure()
    text = report(measurement)
    path = output_path()
    path.write_text(text)
    print(text, end="", flush=True)
    log(f"written to {path}")

    # Fail the make target on a miss or a finding, after the report is out
    if target_row(measurement)["rtl"] > TOGGLE_TARGET or problems(measurement) \
            or throttle_problems(measurement):
        log("the toggle target is missed or the RTL disagrees with the model")
        return 1
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
