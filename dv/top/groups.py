# Group runs of the memory BIST tests

import pytest

from dv.common.runner import run_build, verilator_seed_for
from dv.top.builds import BUILDS, TOPLEVEL


def check_group(label, test_module, groups, name):
    """Run one group in one simulation and fail on any test that did not pass."""
    build_name, tests = groups[name]
    results, outcome = run_build(
        f"[{label}] {name}:", TOPLEVEL, test_module, BUILDS[build_name], tests,
        plusargs=[f"+bdf_group={name}"], verilator_seed=verilator_seed_for(test_module, name),
        run_name=name)
    failures = [f"{test}: {results.get(test) or 'no result'}" for test in tests
                if results.get(test) is not None or test not in results]
    assert outcome == "passed" and not failures, \
        f"{name}: " + ("; ".join(failures) or f"simulation {outcome}")


def group_params(groups, known_failures, regress_groups=()):
    """Group names as test parameters, the known failures marked as strict expected failures
    and the regress groups marked to run in make regress only."""
    params = []
    for name in groups:
        marks = [pytest.mark.regress] if name in regress_groups else []
        if name in known_failures:
            marks.append(pytest.mark.xfail(strict=True, reason=known_failures[name]))
        params.append(pytest.param(name, marks=marks))
    return params
