# Two-die streaming scan test runs

import json
import os
import re
import sys
import time

import cocotb_tools.runner
import pytest

from dv.common.locks import exclusive
from dv.common.runner import results_since, run_cocotb, sim_dir, verilator_seed_for
from dv.top.builds import STREAM_BUILDS, STREAM_SOURCES, STREAM_TOPLEVEL

TEST_MODULE = "dv.top.stream_tests"

# Each build is compiled once, and each group runs its tests in one simulation
GROUPS = {
    "stream_small_topup": ("stream_small", ["StreamTopUpTest"]),
    "stream_small_config": ("stream_small", ["StreamConfigTest", "StreamRegisterTest"]),
    "stream_small_abort": ("stream_small", ["StreamInitAbortTest"]),
    "stream_small_stale": ("stream_small", ["StreamStaleWordsTest", "StreamEmptyingTest"]),
    "stream_small_reset": ("stream_small", ["StreamResetTest"]),
    "stream_small_wait": ("stream_small", ["StreamWaitAbortTest"]),
    "stream_small_pins": ("stream_small", ["StreamPinsAfterAbortTest"]),
    "stream_small_rerun": ("stream_small", ["StreamRerunTest"]),
    "stream_small_raw_reset": ("stream_small", ["StreamRawResetTest"]),
    "stream_small_field": ("stream_small", ["StreamFieldTest"]),
    "stream_small_first": ("stream_small", ["StreamFirstUseTest", "StreamLongPauseTest"]),
    "stream_small8": ("stream_small8", ["StreamTopUpTest", "StreamRerunTest"]),
    "stream_narrow": ("stream_narrow", ["StreamFieldTest"]),
    "stream_narrow_raw": ("stream_narrow", ["StreamLongPacketTest"]),
    "stream_small_tap_memory": ("stream_small", ["StreamTapResetTest", "StreamMemorySessionTest"]),
    "stream_mixed_topup": ("stream_mixed", ["StreamTopUpTest"]),
    "stream_mixed_refused": ("stream_mixed", ["StreamRefusedBesideTest"]),
    "stream_mixed_rerun": ("stream_mixed", ["StreamRerunTest"]),
}

# Plusargs that a group gives its tests beside the build and group names
GROUP_PLUSARGS = {
    "stream_small8": ["+bdf_rerun_layout=spanning", "+bdf_topup_edge=1"],
    # Keep the long session of the mixed bench short, because its small die's pattern period
    # at DIV 4 is 272 cycles against 40 on the other builds at DIV 2
    "stream_mixed_topup": ["+bdf_topup_long=64"],
}

# Compile with one job on each pytest-xdist worker, because the workers already use every
# core they are given, and with two in a run of one process
BUILD_JOBS = 1 if os.environ.get("PYTEST_XDIST_WORKER") else 2

# Let a simulation run on past a failed bound assertion, so that every test still gives
# the verdict of its own checks. The assertions of each group are then judged on their own.
ERROR_LIMIT = 20000
ASSERTION = re.compile(r"%Error: \S+ Assertion failed in (\S+?):?\s")
OTHER_ERROR = re.compile(r"%(Error|Fatal)")

# Groups that run in make regress only. The 8-lane small bench repeats the top-up and
# re-run tests of the 32-lane one, and the mixed bench runs both on an 8-lane bus.
REGRESS_GROUPS = ("stream_small8", "stream_narrow", "stream_narrow_raw")

# Tests that fail on the present design, with the reason, kept as strict expected failures
KNOWN_FAILURES = {}

# Bound assertions that fail on the present design, by group: (assertion names, reason)
KNOWN_ASSERTIONS = {}


_cache = {}


def assertion_failures(output):
    """Hierarchical names of the failed assertions, and every other HDL error line."""
    fired, other = [], []
    for line in output.splitlines():
        match = ASSERTION.search(line)
        if match:
            fired.append(match.group(1))
        elif OTHER_ERROR.search(line) and "error+limit" not in line:
            other.append(line.strip())
    return fired, other


def run_group(name, capfd):
    """Verdicts of a group's simulation, run once in a pytest session. A worker that meets
    a group that another worker has run reads its verdicts from the file that it left."""
    if name in _cache:
        return _cache[name]
    build_name, _ = GROUPS[name]
    build = STREAM_BUILDS[build_name]
    folder = sim_dir(build.simulator, TEST_MODULE, f"{STREAM_TOPLEVEL}_{build.name}")
    verdict_file = folder / f"{name}.verdict.json"
    session = os.environ.get("PYTEST_XDIST_TESTRUNUID")
    with exclusive(folder / f"{name}.lock", f"[test_stream] {name}"):
        if session and verdict_file.is_file():
            saved = json.loads(verdict_file.read_text())
            if saved["session"] == session:
                print(f"[test_stream] {name}: verdicts of another worker's run", flush=True)
                _cache[name] = tuple(saved["verdict"])
                return _cache[name]
        _cache[name] = simulate(name, capfd)
        if session:
            verdict_file.write_text(json.dumps(dict(session=session, verdict=_cache[name])))
    return _cache[name]


def simulate(name, capfd):
    """Build the two-die bench of a group's build and run its tests in one simulation."""
    build_name, tests = GROUPS[name]
    build = STREAM_BUILDS[build_name]
    label = f"[test_stream] {name}:"
    sources, includes = build.sources()
    dies = " and ".join(dict.fromkeys(die.name for die in build.dies))
    print(f"{label} {', '.join(tests)} on the {dies} build", flush=True)
    start = time.time()
    outcome = "passed"
    hdl_build = f"{STREAM_TOPLEVEL}_{build.name}"
    default_jobs = cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    try:
        run_cocotb(
            STREAM_TOPLEVEL, sources + STREAM_SOURCES, TEST_MODULE, includes=includes,
            parameters=build.hdl_parameters(), defines=build.defines(),
            simulator=build.simulator, build_name=hdl_build, testcase=list(tests),
            plusargs=[f"+bdf_build={build.name}", f"+bdf_group={name}",
                      f"+verilator+error+limit+{ERROR_LIMIT}"] + GROUP_PLUSARGS.get(name, []),
            build_args=list(build.build_args),
            verilator_seed=verilator_seed_for(TEST_MODULE, name), run_name=name)
    except (AssertionError, SystemExit, RuntimeError) as error:
        outcome = f"ended with {error!r}"
    finally:
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = default_jobs

    # Read the simulator's output back and pass it on
    captured = capfd.readouterr()
    sys.stdout.write(captured.out)
    sys.stderr.write(captured.err)
    fired, other = assertion_failures(captured.out + captured.err)

    results = results_since(sim_dir(build.simulator, TEST_MODULE, hdl_build, name), start)
    for test in tests:
        verdict = "missing" if test not in results else (results[test] or "passed")
        print(f"{label} {test}: {verdict}", flush=True)
    names = sorted({path.rsplit(".", 1)[-1] for path in fired})
    print(f"{label} {len(fired)} failed assertions {names}, {len(other)} other HDL errors",
          flush=True)
    print(f"{label} simulation {outcome} after {time.time() - start:.0f} s", flush=True)
    return results, outcome, fired, other


def cases():
    for group, (_, tests) in GROUPS.items():
        for test in tests:
            marks = [pytest.mark.xdist_group(group)]
            if group in REGRESS_GROUPS:
                marks.append(pytest.mark.regress)
            reason = KNOWN_FAILURES.get((group, test))
            if reason:
                marks.append(pytest.mark.xfail(strict=True, reason=reason))
            yield pytest.param(group, test, id=f"{group}-{test}", marks=marks)


def assertion_cases():
    for group in GROUPS:
        marks = [pytest.mark.xdist_group(group)]
        if group in REGRESS_GROUPS:
            marks.append(pytest.mark.regress)
        known = KNOWN_ASSERTIONS.get(group)
        if known:
            marks.append(pytest.mark.xfail(strict=True, raises=AssertionError, reason=known[1]))
        yield pytest.param(group, id=group, marks=marks)


@pytest.mark.parametrize("group,test", list(cases()))
def test_stream(group, test, capfd):
    results, outcome, _, other = run_group(group, capfd)
    assert test in results, f"{test} has no result, the simulation {outcome}"
    assert results[test] is None, f"{test}: {results[test]}"
    assert not other, f"HDL errors: {other[:3]}"


@pytest.mark.parametrize("group", list(assertion_cases()))
def test_stream_assertions(group, capfd):
    """No bound assertion fails in the group's simulation. In a group with a known failure,
    any other assertion is a failure of its own."""
    _, outcome, fired, _ = run_group(group, capfd)
    known = KNOWN_ASSERTIONS.get(group)
    if known:
        others = sorted({path for path in fired if path.rsplit(".", 1)[-1] not in known[0]})
        if others:
            raise RuntimeError(f"assertions other than the known ones failed: {others[:3]}")
    assert not fired, f"{len(fired)} failed assertions, first {fired[:3]} ({outcome})"
