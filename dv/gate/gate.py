# Gate-level simulation of the synthesized small build

import argparse
import os
import re
import sys
import time
from pathlib import Path

from cocotb_tools.check_results import get_results

from dv.common.runner import build_root, read_filelist, run_cocotb
from dv.top.builds import BUILDS, COLLAR_FILELIST, TB_SOURCES, TOPLEVEL

BUILD_NAME = "small"
TEST_MODULE = "dv.gate.gate_tests"
TESTS = ["reset_from_x_test", "bist_smoke_test"]
WRAPPER = Path(__file__).resolve().parent / "bdf_lbist_top_gate.v"
CELL_FOLDER = Path("ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog")
NETLIST_MODULE = "bdf_lbist_top"


def log(message):
    print(f"[gate] {message}", flush=True)


def default_netlist():
    return build_root() / "syn" / BUILD_NAME / "results" / "ihp-sg13g2" / \
        f"bdf_lbist_{BUILD_NAME}" / "base" / "1_2_yosys.v"


def cell_models():
    """IHP standard cell models from the PDK."""
    if "PDK_ROOT" not in os.environ:
        raise RuntimeError("PDK_ROOT is not set")
    folder = Path(os.environ["PDK_ROOT"]) / CELL_FOLDER
    models = sorted(folder.glob("*.v"))
    if not models:
        raise RuntimeError(f"no cell models in {folder}")
    return models


def rename_netlist(netlist, work):
    """Copy the netlist with its top renamed, so the wrapper can take the parameters."""
    text = netlist.read_text()
    renamed, count = re.subn(rf"^module {NETLIST_MODULE}\s*\(", f"module {NETLIST_MODULE}_netlist(",
                             text, flags=re.MULTILINE)
    if count != 1:
        raise RuntimeError(f"{netlist}: {count} definitions of {NETLIST_MODULE}, expected 1")
    work.mkdir(parents=True, exist_ok=True)
    target = work / f"{NETLIST_MODULE}_netlist.v"
    target.write_text(renamed)
    return target


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, default=None)
    args = parser.parse_args(argv)
    netlist = (args.netlist or default_netlist()).resolve()
    if not netlist.is_file():
        log(f"netlist {netlist} not found, run the flow synthesis of the small build first")
        return 1

    start = time.time()
    work = build_root() / "gate"
    build = BUILDS[BUILD_NAME]
    # The testbench places the memory collars, which stay RTL around the netlist
    collar_sources, collar_includes, _ = read_filelist(COLLAR_FILELIST)
    sources = (cell_models() + [rename_netlist(netlist, work), WRAPPER] + collar_sources +
               TB_SOURCES)
    log(f"{netlist} with {len(sources)} source files, tests {', '.join(TESTS)}")
    results = run_cocotb(
        TOPLEVEL,
        sources,
        TEST_MODULE,
        includes=collar_includes,
        parameters=build.hdl_parameters(),
        simulator="icarus",
        build_name=f"{TOPLEVEL}_{BUILD_NAME}",
        testcase=TESTS,
        build_args=["-gno-specify"],
        plusargs=[f"+bdf_build={BUILD_NAME}", "+bdf_gate"],
    )
    test_count, failure_count = get_results(Path(results))
    log(f"{test_count} tests, {failure_count} failed, {time.time() - start:.0f} s")
    if test_count != len(TESTS) or failure_count:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
