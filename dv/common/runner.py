"""cocotb test runner"""

import functools
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

from dv.common.locks import exclusive

REPO_ROOT = Path(__file__).resolve().parents[2]
LINT_CONFIG = REPO_ROOT / "rtl" / "lint" / "bdf_lint.vlt"
COVERAGE_CONFIG = REPO_ROOT / "dv" / "cover" / "bdf_coverage.vlt"
DEFAULT_SEED = 1

# Fingerprint of the sources a thinned Verilator model was built from
MODEL_STAMP = "bdf_model.sha256"

# Verilator starts every variable from a seeded random value
VERILATOR_BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]

# Line, branch and cover point counts of every Verilator run, off with BDF_COVERAGE=0
COVERAGE_BUILD_ARGS = ["--coverage-line", "--coverage-user"]

# C++ of a model compiled without optimization, with BDF_UNOPTIMIZED=1, for a model that
# runs too few cycles to repay an optimized compile
UNOPTIMIZED_BUILD_ARGS = ["-CFLAGS", "-O0"]

# Put this interpreter first on PATH, because the Verilator makefile runs python3 with the
# PYTHONPATH that cocotb passes down, and another version fails on that library path.
INTERPRETER_BIN = str(Path(sys.executable).parent)
if os.environ.get("PATH", "").split(os.pathsep)[0] != INTERPRETER_BIN:
    os.environ["PATH"] = INTERPRETER_BIN + os.pathsep + os.environ.get("PATH", "")


def use_compile_cache():
    """Send the C++ compiles of Verilator's makefile through ccache, off with BDF_CCACHE=0.

    The cache sits in the build folder unless CCACHE_DIR names another, so it works with
    an empty HOME. The make of a model runs in its own folder with relative file names, so
    the folder is left out of the hash and models built in different folders share entries.
    """
    if os.environ.get("BDF_CCACHE", "1") == "0" or shutil.which("ccache") is None:
        return
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(build_root() / "ccache"))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")


def verilator_seed_for(*names):
    """Fixed, non-zero seed of Verilator's random initial values for one test run."""
    return zlib.crc32(":".join(str(name) for name in names).encode()) % 0x7FFFFFFE + 1


def build_root():
    return Path(os.environ.get("BDF_BUILD_DIR", REPO_ROOT / "build")).resolve()


def run_name_of(testcase):
    """Folder and coverage file name of a simulation, named by its tests."""
    if testcase is None:
        return "all"
    if isinstance(testcase, str):
        return testcase
    return "+".join(testcase)


def sim_dir(simulator, test_module, build_name, run_name=None):
    """Folder that one simulation runs in, or the parent of a module's runs on a build."""
    folder = build_root() / "sim" / simulator / test_module.rsplit(".", 1)[-1] / build_name
    return folder if run_name is None else folder / run_name


def model_dir(simulator, build_name, configuration):
    """Build folder of one configuration, which every test module shares."""
    digest = hashlib.sha256(repr(configuration).encode()).hexdigest()[:12]
    return build_root() / "sim" / simulator / "models" / f"{build_name}-{digest}"


@functools.cache
def verilator_version():
    return subprocess.run(["verilator", "--version"], capture_output=True, text=True,
                          check=True).stdout.strip()


def model_fingerprint(configuration, sources, includes):
    """Digest of everything a Verilator model is made from: the configuration, the
    Verilator and cocotb versions, and the contents of every source and include file."""
    import cocotb

    digest = hashlib.sha256(repr(configuration).encode())
    digest.update(f"{verilator_version()}\n{cocotb.__version__}\n".encode())
    files = [Path(source) for source in sources]
    for folder in includes:
        files += sorted(path for path in Path(folder).rglob("*") if path.is_file())
    for path in files:
        digest.update(f"{path}\n".encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def keep_model_files():
    return os.environ.get("BDF_KEEP_MODEL_FILES", "0") == "1"


def thin_model(build_dir, toplevel):
    """Delete everything but the executable from a built Verilator model folder.

    The generated C++, objects, archives and precompiled headers of one model take up to
    1.1 GB, the executable a tenth of that, and the suite builds over fifty models. The
    fingerprint file, not make, then tells whether the model is current.
    """
    for path in build_dir.iterdir():
        if path.name != toplevel and path.name != MODEL_STAMP:
            if path.is_dir() and not path.is_symlink():
                shutil.rmtree(path)
            else:
                path.unlink()


def record_time(message):
    """Print a build or run time and add it to sim/times.log, because pytest-xdist shows
    the output of passing tests nowhere."""
    print(message, flush=True)
    path = build_root() / "sim" / "times.log"
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "a") as log:
        log.write(f"{time.strftime('%H:%M:%S')} {message}\n")


def child_cpu():
    """CPU seconds of the finished child processes, compilers and simulators included."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def coverage_enabled():
    return os.environ.get("BDF_COVERAGE", "1") != "0"


def unoptimized():
    return os.environ.get("BDF_UNOPTIMIZED", "0") == "1"


def coverage_file(test_module, build_name, testcase, run_name=None):
    """Coverage data file of one simulation, named by its tests unless run_name is given."""
    name = run_name or run_name_of(testcase)
    return build_root() / "coverage" / test_module.rsplit(".", 1)[-1] / build_name / f"{name}.dat"


def read_filelist(path):
    """Return the sources, include folders and parameters of a .f file."""
    path = Path(path)
    if not path.is_absolute():
        path = REPO_ROOT / path
    sources = []
    includes = []
    parameters = {}
    for line_number, line in enumerate(path.read_text().splitlines(), start=1):
        tokens = line.split("//", 1)[0].split()
        while tokens:
            token = tokens.pop(0)
            if token == "-f" and tokens:
                nested = read_filelist(tokens.pop(0))
                sources += nested[0]
                includes += nested[1]
                parameters.update(nested[2])
            elif token.startswith("+incdir+"):
                includes += [REPO_ROOT / folder for folder in token.split("+")[2:] if folder]
            elif match := re.fullmatch(r"-G(\w+)=(\S+)", token):
                parameters[match.group(1)] = match.group(2)
            elif token.startswith(("-", "+")):
                raise ValueError(f"{path}:{line_number}: option {token} is not understood")
            else:
                sources.append(REPO_ROOT / token)
    return sources, includes, parameters


def run_cocotb(
    toplevel,
    sources,
    test_module,
    *,
    includes=(),
    parameters=None,
    defines=None,
    simulator="verilator",
    build_name=None,
    testcase=None,
    seed=DEFAULT_SEED,
    build_args=(),
    plusargs=(),
    verilator_seed=None,
    run_name=None,
):
    """Build toplevel and run the cocotb tests of test_module on it.

    seed seeds cocotb and, unless verilator_seed is given, Verilator's random initial
    values. verilator_seed_for derives a fixed seed from names, so that different runs
    start from different states and every run is repeatable.

    A configuration is built once into a folder that every test module shares. Each
    simulation runs in a folder and writes a coverage file of its own, both named by
    run_name, or by its tests when run_name is None. Two simulations that may run at the
    same time must differ in module, build name or run name.
    """
    parameters = dict(parameters or {})
    sources = [Path(source) for source in sources]
    missing = [str(source) for source in sources if not source.is_file()]
    if missing:
        raise FileNotFoundError(f"sources not found: {', '.join(missing)}")

    # Name the build by its module and parameters
    if build_name is None:
        suffix = "_".join(f"{name}{value}" for name, value in sorted(parameters.items()))
        build_name = re.sub(r"[^\w.-]", "_", f"{toplevel}_{suffix}" if suffix else toplevel)
    run_name = run_name or run_name_of(testcase)
    test_dir = sim_dir(simulator, test_module, build_name, run_name)

    # Add simulator options
    build_args = list(build_args)
    plusargs = list(plusargs)
    test_args = []
    if simulator == "verilator":
        sources = [LINT_CONFIG] + sources
        build_args = VERILATOR_BUILD_ARGS + build_args
        if unoptimized() and "-O0" not in build_args:
            build_args += UNOPTIMIZED_BUILD_ARGS
        if verilator_seed is None:
            verilator_seed = seed
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{verilator_seed}"] + plusargs
        print(f"[runner] {build_name}: Verilator initial state seed {verilator_seed}", flush=True)

    # Write the coverage of this run to its own file, one point per instance
    if simulator == "verilator" and coverage_enabled():
        sources = [COVERAGE_CONFIG] + sources
        build_args = COVERAGE_BUILD_ARGS + build_args
        data_file = coverage_file(test_module, build_name, testcase, run_name)
        data_file.parent.mkdir(parents=True, exist_ok=True)
        data_file.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data_file}")
        test_args.append("--coverage-per-instance")

    # Build the model, or find it built by another test or worker
    if simulator == "verilator":
        use_compile_cache()
    configuration = dict(
        toplevel=toplevel, sources=[str(source) for source in sources],
        includes=[str(include) for include in includes], defines=dict(defines or {}),
        parameters=parameters, build_args=build_args)
    build_dir = model_dir(simulator, build_name, configuration)
    runner = get_runner(simulator)
    wait_start = time.time()
    with exclusive(build_dir.with_name(build_dir.name + ".lock"), f"[runner] {build_name} build"):
        build_start = time.time()
        build_cpu = child_cpu()

        # A Verilator model is thinned to its executable once built, so make can no longer
        # tell whether it is current: the fingerprint of its sources does. A model whose
        # fingerprint differs, or a folder without one, is built again from scratch.
        thin = simulator == "verilator" and not keep_model_files()
        stamp = build_dir / MODEL_STAMP
        fingerprint = model_fingerprint(configuration, sources, includes) if thin else None
        current = (thin and stamp.is_file() and stamp.read_text() == fingerprint
                   and (build_dir / toplevel).is_file())
        if not current:
            stamp.unlink(missing_ok=True)
            runner.build(
                sources=sources,
                includes=list(includes),
                defines=dict(defines or {}),
                parameters=parameters,
                build_args=build_args,
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                timescale=("1ns", "1ps"),
                clean=thin and build_dir.is_dir(),
            )
            if thin:
                thin_model(build_dir, toplevel)
                stamp.write_text(fingerprint)
        record_time(f"[runner] {build_name}: build "
                    f"{'found current' if current else 'ready'} in "
                    f"{time.time() - build_start:.0f} s ({child_cpu() - build_cpu:.0f} s of CPU) "
                    f"after waiting {build_start - wait_start:.0f} s")

    # Run the tests and require at least one result
    test_start = time.time()
    test_cpu = child_cpu()
    results = runner.test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=test_module,
        testcase=testcase,
        seed=seed,
        plusargs=plusargs,
        test_args=test_args,
        build_dir=build_dir,
        test_dir=test_dir,
        timescale=("1ns", "1ps"),
    )
    record_time(f"[runner] {build_name} {run_name}: simulated in {time.time() - test_start:.0f} s "
                f"({child_cpu() - test_cpu:.0f} s of CPU)")
    test_count, failure_count = get_results(Path(results))
    assert test_count > 0, f"{test_module} ran no cocotb test on {toplevel}"
    assert failure_count == 0, f"{failure_count} of {test_count} cocotb tests failed"
    return results


def results_since(folder, start):
    """First failure message, or None, of every cocotb test in results written after start."""
    results = {}
    for path in folder.glob("*.xml"):
        if path.stat().st_mtime < start:
            continue
        for case in ElementTree.parse(path).iter("testcase"):
            failures = [failure.get("message") or "failed" for failure in case.iter("failure")]
            failures += [error.get("message") or "error" for error in case.iter("error")]
            results[case.get("name")] = failures[0].splitlines()[0] if failures else None
    return results


def run_build(label, toplevel, test_module, build, tests, *, plusargs=(), verilator_seed=None,
              run_name=None):
    """Build one testbench build of dv/top and run tests in one simulation.

    Returns the first failure message, or None, of every test that wrote a result, and
    how the simulation ended. Simulations of one module and build that may run at the
    same time need run names of their own (see run_cocotb).
    """
    sources, includes, _ = build.sources()
    build_name = f"{toplevel}_{build.name}"
    print(f"{label} {', '.join(tests)} on the {build.name} build", flush=True)
    start = time.time()
    outcome = "passed"
    try:
        run_cocotb(
            toplevel,
            sources,
            test_module,
            includes=includes,
            parameters=build.hdl_parameters(),
            defines=build.defines(),
            simulator=build.simulator,
            build_name=build_name,
            testcase=list(tests),
            plusargs=[f"+bdf_build={build.name}", *plusargs],
            build_args=list(build.build_args),
            verilator_seed=verilator_seed,
            run_name=run_name,
        )
    except (AssertionError, SystemExit, RuntimeError) as error:
        outcome = f"ended with {error!r}"

    # Read every verdict from the results files, because the runner exits without naming
    # the failed tests
    folder = sim_dir(build.simulator, test_module, build_name, run_name or run_name_of(tests))
    results = results_since(folder, start)
    for name in tests:
        verdict = "missing" if name not in results else (results[name] or "passed")
        print(f"{label} {name}: {verdict}", flush=True)
    print(f"{label} simulation {outcome} after {time.time() - start:.0f} s", flush=True)
    return results, outcome
