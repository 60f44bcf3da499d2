# Elaboration checks of the domain tables

import shutil
import subprocess

import pytest

from dv.common.runner import REPO_ROOT

SMALL_LIST = REPO_ROOT / "rtl" / "bdf_lbist_small.f"


def lengths(*values):
    return "104'h" + format(sum(value << (13 * index) for index, value in enumerate(values)), "x")


def domains(width, entries):
    return f"{width}'h" + format(sum(entry << (3 * index) for index, entry in enumerate(entries)), "x")


# Small build: 32 chains, 16 control and 16 observe points, 2 domains, MAX_CHAIN_LEN 256
CASES = [
    ("shipped tables", {}, True),
    ("unequal lengths", {"DOMAIN_CHAIN_LEN": lengths(37, 256)}, True),
    ("every chain in domain 1", {"CHAIN_DOMAIN": domains(1536, [1] * 32)}, True),
    ("unused chain entries ignored", {"CHAIN_DOMAIN": domains(1536, [0] * 32 + [7] * 480)}, True),
    ("unbuilt domain lengths ignored", {"DOMAIN_CHAIN_LEN": lengths(256, 2, 0, 9000)}, True),
    ("chain in an unbuilt domain", {"CHAIN_DOMAIN": domains(1536, [0] * 31 + [2])}, False),
    ("control point in an unbuilt domain", {"TP_CTRL_DOMAIN": domains(768, [0] * 15 + [5])}, False),
    ("observe point in an unbuilt domain", {"TP_OBS_DOMAIN": domains(768, [3])}, False),
    ("length below 2", {"DOMAIN_CHAIN_LEN": lengths(256, 1)}, False),
    ("length above MAX_CHAIN_LEN", {"DOMAIN_CHAIN_LEN": lengths(256, 257)}, False),
    ("no domain at MAX_CHAIN_LEN", {"DOMAIN_CHAIN_LEN": lengths(255, 200)}, False),
]


@pytest.mark.parametrize(("name", "overrides", "legal"), CASES, ids=[case[0] for case in CASES])
def test_domain_tables(name, overrides, legal):
    verilator = shutil.which("verilator")
    assert verilator, "verilator not found"
    command = [verilator, "--lint-only", "-Wno-fatal", "+1364-2005ext+v",
               "--top-module", "bdf_lbist_top", "-f", str(SMALL_LIST)]
    command += [f"-G{parameter}={value}" for parameter, value in overrides.items()]
    print(f"elaborating the small build with {name}, expecting it to be "
          f"{'accepted' if legal else 'refused'}")
    result = subprocess.run(command, cwd=REPO_ROOT, capture_output=True, text=True)
    missing = "bdf_illegal_configuration" in result.stderr
    if legal:
        assert result.returncode == 0 and not missing, result.stderr[-2000:]
    else:
        assert missing, f"{name} elaborated without the illegal-configuration error"
