# Two-die streaming scan test runs

import time

import pytest

from dv.common.runner import results_since, run_cocotb, sim_dir, verilator_seed_for
from dv.top.builds import STREAM_BUILDS, STREAM_SOURCES, STREAM_TOPLEVEL

TEST_MODULE = "dv.top.stream_tests"

# Each build is compiled once, and each group runs its tests in one simulation. A failed
# bound assertion stops the whole simulation, so the tests that meet a known checker
# failure run in groups of their own.
GROUPS = {
    "stream_small_topup": ("stream_small", ["StreamTopUpTest"]),
    "stream_small_config": ("stream_small", ["StreamConfigTest", "StreamRegisterTest"]),
    "stream_small_abort": ("stream_small", ["StreamInitAbortTest"]),
    "stream_small_stale": ("stream_small", ["StreamStaleWordsTest"]),
    "stream_small_reset": ("stream_small", ["StreamResetTest"]),
    "stream_small_wait": ("stream_small", ["StreamWaitAbortTest"]),
    "stream_small_rerun": ("stream_small", ["StreamRerunTest"]),
    "stream_small_raw_reset": ("stream_small", ["StreamRawResetTest"]),
    "stream_wide": ("stream_wide", ["StreamTopUpTest", "StreamFieldTest"]),
    "stream_wide_rerun": ("stream_wide", ["StreamRerunTest"]),
    "stream_narrow": ("stream_narrow", ["StreamFieldTest"]),
    "stream_narrow_raw": ("stream_narrow", ["StreamLongPacketTest"]),
}

# Tests that fail on the present design, with the reason, kept as strict expected failures
WAIT = ("bdf_occ_checker shift_pulse_present fails when a load waits for a word or a raw "
        "unload waits for a free transmit entry, which the specification allows in stream mode")
STALE = ("bdf_async_fifo_checker fifo_head_pointer fails when START empties a receive FIFO "
         "that holds words")
KNOWN_FAILURES = {
    ("stream_small_wait", "StreamWaitAbortTest"): WAIT,
    ("stream_narrow_raw", "StreamLongPacketTest"): WAIT,
    ("stream_small_stale", "StreamStaleWordsTest"): STALE,
}


_cache = {}


def run_group(name):
    """Build the two-die bench of a group's build and run its tests in one simulation."""
    if name in _cache:
        return _cache[name]
    build_name, tests = GROUPS[name]
    build = STREAM_BUILDS[build_name]
    label = f"[test_stream] {name}:"
    sources, includes, _ = build.sources()
    print(f"{label} {', '.join(tests)} on the {build.name} build", flush=True)
    start = time.time()
    outcome = "passed"
    hdl_build = f"{STREAM_TOPLEVEL}_{build.name}"
    try:
        run_cocotb(
            STREAM_TOPLEVEL, sources + STREAM_SOURCES, TEST_MODULE, includes=includes,
            parameters=build.hdl_parameters(), defines=build.defines(),
            simulator=build.simulator, build_name=hdl_build, testcase=list(tests),
            plusargs=[f"+bdf_build={build.name}", f"+bdf_group={name}"],
            build_args=list(build.build_args),
            verilator_seed=verilator_seed_for(TEST_MODULE, name), run_name=name)
    except (AssertionError, SystemExit, RuntimeError) as error:
        outcome = f"ended with {error!r}"
    results = results_since(sim_dir(build.simulator, TEST_MODULE, hdl_build, name), start)
    for test in tests:
        verdict = "missing" if test not in results else (results[test] or "passed")
        print(f"{label} {test}: {verdict}", flush=True)
    print(f"{label} simulation {outcome} after {time.time() - start:.0f} s", flush=True)
    _cache[name] = (results, outcome)
    return _cache[name]


def cases():
    for group, (_, tests) in GROUPS.items():
        for test in tests:
            marks = [pytest.mark.xdist_group(group)]
            reason = KNOWN_FAILURES.get((group, test))
            if reason:
                marks.append(pytest.mark.xfail(strict=True, reason=reason))
            yield pytest.param(group, test, id=f"{group}-{test}", marks=marks)


@pytest.mark.parametrize("group,test", list(cases()))
def test_stream(group, test):
    results, outcome = run_group(group)
    assert test in results, f"{test} has no result, the simulation {outcome}"
    assert results[test] is None, f"{test}: {results[test]}"

