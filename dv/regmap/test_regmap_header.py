"""Register header agreement with the RTL register map"""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
REGMAP_VH = REPO_ROOT / "rtl" / "include" / "bdf_regmap.vh"
DEFS_VH = REPO_ROOT / "rtl" / "include" / "bdf_defs.vh"
HEADER = REPO_ROOT / "sw" / "bdf_lbist_regs.h"
INTERFACE = REPO_ROOT / "doc" / "interface.rst"

# Encodings of bdf_defs.vh that software sees
DEFS_PREFIXES = ("MODE_", "DIV_SEL_", "FILL_", "CFG_", "SEQ_")

# Throttle constants of bdf_defs.vh that software sees, as values or as field masks
DEFS_VALUES = ("THR_AGE_UNIT_CYCLES", "THR_LEVEL_HOLD")
DEFS_MASKS = {"THR_ADDED_WIDTH": "THR_ADDED"}

# Temperature fields of the throttle window, each RM_THR_TEMP_FIELD_WIDTH bits wide
TEMP_FIELDS = ("THR_TH_1", "THR_TH_2", "THR_TH_3", "THR_TH_CRIT", "THR_HYST", "THR_CODE")

# Limits of the address windows, the largest build the map allows
MAX_SESSIONS = 8
MAX_SEEDS = 64
MAX_MASK_WORDS = 16
MAX_TP_WORDS = 8
MAX_GOLDENS = 1024
MAX_DOMAINS = 8
MAX_MEMS = 16

LOCALPARAM = re.compile(r"localparam\s+(?:\[(\d+):(\d+)\]|integer)\s+(\w+)\s*=\s*([^;]+);")
LITERAL = re.compile(r"(\d+)'([hdb])([0-9a-fA-F_]+)")
DEFINE = re.compile(r"#define\s+(\w+)(\(([^)]*)\))?(\s+.*)?$")


LINT_PRAGMA = re.compile(r"/\* verilator lint_(off|on) [A-Z]+ \*/")


def parse_verilog_value(text, width, where):
    """Return the value of a sized or plain Verilog literal."""
    text = text.strip()
    if match := LITERAL.fullmatch(text):
        size = int(match.group(1))
        base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base)
        assert value < (1 << size), f"{where}: {text} does not fit {size} bits"
    elif text.isdigit():
        value = int(text)
    else:
        raise AssertionError(f"{where}: value {text!r} is not a literal")
    if width is not None:
        assert value < (1 << width), f"{where}: {text} does not fit the declared {width} bits"
    return value


def parse_localparams(path):
    """Return every localparam of an include file; any line that cannot be read fails."""
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        code = line.split("//", 1)[0].strip()
        if not code or LINT_PRAGMA.fullmatch(code):
            continue
        where = f"{path.name}:{number}"
        match = LOCALPARAM.fullmatch(code)
        assert match, f"{where}: line not understood: {code!r}"
        msb, lsb, name, text = match.groups()
        width = int(msb) - int(lsb) + 1 if msb is not None else None
        assert name not in values, f"{where}: {name} defined twice"
        values[name] = parse_verilog_value(text, width, where)
    assert values, f"{path} holds no localparam"
    return values


def parse_param_fields(path):
    """Return {register: (address, [(lsb, msb, name)])} for the PARAM registers."""
    text = path.read_text()
    rows = re.findall(
        r"\* - (0x[0-9A-Fa-f]+)\s*\n\s*- ``(PARAM\d)``\s*\n"
        r"\s*- RO\s*\n\s*- build\s*\n\s*- ([^\n]+)",
        text,
    )
    fields = {}
    for address, register, cell in rows:
        entries = re.findall(r"\[(\d+):(\d+)\] ``(\w+)``", cell)
        assert entries, f"fields of {register} not understood: {cell!r}"
        fields[register] = (int(address, 16),
                            [(int(lo), int(hi), name) for hi, lo, name in entries])
    found = sorted(fields)
    assert found == ["PARAM0", "PARAM1", "PARAM2", "PARAM3", "PARAM4", "PARAM5"], \
        f"PARAM rows found: {found}"
    return fields


def parse_header(path):
    """Return the object-like and function-like macro names of the header."""
    objects, functions = [], []
    lines = path.read_text().splitlines()
    for number, line in enumerate(lines, start=1):
        if not line.startswith("#define"):
            continue
        match = DEFINE.match(line)
        assert match, f"{path.name}:{number}: define not understood: {line!r}"
        name, call, parameters, body = match.groups()
        if call:
            functions.append((name, [p.strip() for p in parameters.split(",")]))
        elif body is not None:
            objects.append(name)
    return objects, functions


def mask(width, lsb=0):
    return ((1 << width) - 1) << lsb


def expected_objects(regmap, defs, params):
    """Return the values the header must hold and those it may hold."""
    required, optional = {}, {}
    for name, value in regmap.items():
        assert name.startswith("RM_"), f"{name} does not carry the RM_ prefix"
        stem = name[3:]
        if stem.endswith("_LSB"):
            field = stem[:-4]
            required[f"BDF_{field}_SHIFT"] = value
        elif stem.endswith("_WIDTH") and f"RM_{stem[:-6]}_LSB" in regmap:
            field = stem[:-6]
            required[f"BDF_{field}_MASK"] = mask(value, regmap[f"RM_{field}_LSB"])
        elif stem.endswith("_WIDTH"):
            required[f"BDF_{stem}"] = value
            optional[f"BDF_{stem[:-6]}_MASK"] = mask(value)
        elif stem.endswith("_BIT"):
            required[f"BDF_{stem}"] = value
            optional[f"BDF_{stem[:-4]}"] = 1 << value
        else:
            required[f"BDF_{stem}"] = value
    for name, value in defs.items():
        if name.startswith(DEFS_PREFIXES) or name in DEFS_VALUES:
            required[f"BDF_{name}"] = value
        if name in DEFS_MASKS:
            required[f"BDF_{DEFS_MASKS[name]}_MASK"] = mask(value)
    for field in TEMP_FIELDS:
        required[f"BDF_{field}_MASK"] = mask(regmap["RM_THR_TEMP_FIELD_WIDTH"],
                                             regmap[f"RM_{field}_LSB"])
    for register, (address, fields) in params.items():
        assert regmap[f"RM_{register}"] == address, \
            f"{register} address differs from the specification"
        for lsb, msb, field in fields:
            required[f"BDF_{register}_{field}_SHIFT"] = lsb
            required[f"BDF_{register}_{field}_MASK"] = mask(msb - lsb + 1, lsb)
    return required, optional


def expected_calls(regmap):
    """Return (macro, arguments, value) for every window macro of the header."""
    calls = []
    fields = ("_LSB", "_WIDTH", "_BIT")
    session_offsets = [v for k, v in regmap.items()
                       if k.startswith("RM_SESS_") and not k.endswith(fields)]
    result_offsets = [v for k, v in regmap.items()
                      if k.startswith("RM_RES_") and not k.endswith(fields)]
    window_constants = ("RM_MEM_BASE", "RM_MEM_STRIDE", "RM_MEM_WORDS", "RM_MEM_FIRST_RW_WORD")
    memory_offsets = [v for k, v in regmap.items() if k.startswith("RM_MEM_")
                      and not k.endswith(fields) and k not in window_constants]
    for session in range(MAX_SESSIONS):
        for offset in session_offsets:
            value = regmap["RM_SESSION_BASE"] + session * regmap["RM_SESSION_STRIDE"] + offset
            calls.append(("BDF_SESSION_ADDR", (session, offset), value))
        for offset in result_offsets:
            value = regmap["RM_RESULT_BASE"] + session * regmap["RM_RESULT_STRIDE"] + offset
            calls.append(("BDF_RESULT_ADDR", (session, offset), value))
        for word in range(MAX_TP_WORDS):
            value = regmap["RM_TP_BASE"] + session * regmap["RM_TP_STRIDE"] + 4 * word
            calls.append(("BDF_TP_CTRL_ADDR", (session, word), value))
            calls.append(("BDF_TP_OBS_ADDR", (session, word), value + regmap["RM_TP_OBS_OFFSET"]))
    for memory in range(MAX_MEMS):
        for offset in memory_offsets:
            value = regmap["RM_MEM_BASE"] + memory * regmap["RM_MEM_STRIDE"] + offset
            calls.append(("BDF_MEM_ADDR", (memory, offset), value))
    for seed in range(MAX_SEEDS):
        value = regmap["RM_SEED_BASE"] + seed * regmap["RM_SEED_STRIDE"]
        calls.append(("BDF_SEED_LO_ADDR", (seed,), value))
        calls.append(("BDF_SEED_HI_ADDR", (seed,), value + 4))
    for word in range(MAX_MASK_WORDS):
        calls.append(("BDF_STATIC_MASK_ADDR", (word,), regmap["RM_STATIC_MASK_BASE"] + 4 * word))
    for golden in range(MAX_GOLDENS):
        value = regmap["RM_GOLDEN_BASE"] + golden * regmap["RM_GOLDEN_STRIDE"]
        calls.append(("BDF_GOLDEN_LO_ADDR", (golden,), value))
        calls.append(("BDF_GOLDEN_HI_ADDR", (golden,), value + 4))
    for domain in range(MAX_DOMAINS):
        calls.append(("BDF_PULSE_COUNT_SHIFT", (domain,), domain * regmap["RM_PULSE_COUNT_FIELD"]))
        calls.append(("BDF_PULSE_START_SHIFT", (domain,), domain * regmap["RM_PULSE_START_FIELD"]))
    for entry in range(regmap["RM_XSLICE_ENTRIES"]):
        calls.append(("BDF_XSLICE_OFFSET", (entry,), regmap[f"RM_SESS_XSLICE{entry // 2}"]))
        calls.append(("BDF_XSLICE_SHIFT", (entry,), 16 * (entry % 2)))
    return calls


def compare(expected, actual):
    """Return one message per value that is missing or differs."""
    problems = []
    for name, value in expected.items():
        if name not in actual:
            problems.append(f"{name} missing from the header")
        elif actual[name] != value:
            problems.append(f"{name} is {actual[name]:#x} in the header, {value:#x} in the RTL")
    return problems


@pytest.fixture(scope="module")
def sources():
    for path in (REGMAP_VH, DEFS_VH, HEADER, INTERFACE):
        assert path.is_file(), f"{path} not found"
    print(f"parsing {REGMAP_VH.relative_to(REPO_ROOT)}, {DEFS_VH.relative_to(REPO_ROOT)} "
          f"and {INTERFACE.relative_to(REPO_ROOT)}")
    regmap = parse_localparams(REGMAP_VH)
    defs = parse_localparams(DEFS_VH)
    params = parse_param_fields(INTERFACE)
    print(f"parsing {HEADER.relative_to(REPO_ROOT)}")
    objects, functions = parse_header(HEADER)
    required, optional = expected_objects(regmap, defs, params)
    calls = expected_calls(regmap)
    print(f"{len(regmap)} register map constants, {len(required)} required and "
          f"{len(optional)} optional header values, {len(calls)} window macro calls")
    return {
        "regmap": regmap,
        "objects": objects,
        "functions": dict(functions),
        "required": required,
        "optional": optional,
        "calls": calls,
    }


@pytest.fixture(scope="module")
def header_values(sources, tmp_path_factory):
    """Compile a program that prints every header value, run it and read its output."""
    compiler = shutil.which("gcc") or shutil.which("cc")
    assert compiler, "no C compiler on PATH"
    folder = tmp_path_factory.mktemp("regs")
    lines = [
        "#include <stdio.h>",
        "#include <string.h>",
        '#include "bdf_lbist_regs.h"',
        "static uint32_t regs[0x8000 / 4];",
        "int main(void) {",
    ]
    for name in sources["objects"]:
        lines.append(f'  printf("{name} %llu\\n", (unsigned long long)({name}));')
    for index, (name, arguments, _) in enumerate(sources["calls"]):
        text = ", ".join(f"{a}u" for a in arguments)
        lines.append(f'  printf("call{index} %llu\\n", (unsigned long long)({name}({text})));')
    lines += [
        "  memset(regs, 0, sizeof(regs));",
        "  BDF_REG(regs, BDF_STATUS) = 0x5A5Au;",
        '  printf("access %llu\\n", (unsigned long long)regs[BDF_STATUS / 4u]);',
        "  return 0;",
        "}",
    ]
    program = folder / "print_regs.c"
    program.write_text("\n".join(lines) + "\n")
    binary = folder / "print_regs"
    print(f"compiling the header with {compiler}")
    build = subprocess.run(
        [compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic",
         f"-I{HEADER.parent}", str(program), "-o", str(binary)],
        capture_output=True, text=True, check=False,
    )
    assert build.returncode == 0, f"header does not compile:\n{build.stderr}"
    run = subprocess.run([str(binary)], capture_output=True, text=True, check=True)
    values = {}
    for line in run.stdout.splitlines():
        name, value = line.split()
        values[name] = int(value)
    expected_count = len(sources["objects"]) + len(sources["calls"]) + 1
    assert len(values) == expected_count, f"read {len(values)} of {expected_count} values"
    return values


def test_header_holds_every_register_map_value(sources, header_values):
    print(f"checking {len(sources['required'])} required values")
    problems = compare(sources["required"], header_values)
    present = {k: v for k, v in sources["optional"].items() if k in header_values}
    print(f"checking {len(present)} optional values present in the header")
    problems += compare(present, header_values)
    assert not problems, "\n".join(problems)


def test_header_holds_nothing_unchecked(sources):
    known = set(sources["required"]) | set(sources["optional"])
    unchecked = [name for name in sources["objects"] if name not in known]
    print(f"{len(sources['objects'])} object macros in the header")
    assert not unchecked, f"header values with no register map source: {unchecked}"
    called = {name for name, _, _ in sources["calls"]} | {"BDF_REG"}
    missing = sorted(called - set(sources["functions"]))
    extra = sorted(set(sources["functions"]) - called)
    assert not missing, f"window macros missing from the header: {missing}"
    assert not extra, f"window macros that are not checked: {extra}"


def test_window_macros(sources, header_values):
    problems = []
    for index, (name, arguments, value) in enumerate(sources["calls"]):
        actual = header_values[f"call{index}"]
        if actual != value:
            problems.append(f"{name}{arguments} is {actual:#x}, expected {value:#x}")
    print(f"checked {len(sources['calls'])} window macro calls")
    assert not problems, "\n".join(problems[:20])
    assert header_values["access"] == 0x5A5A, "BDF_REG does not reach the word at its offset"


def test_comparison_detects_each_change(sources, header_values):
    """Change each header value in turn and require the comparison to report it."""
    expected = sources["required"]
    actual = {k: header_values[k] for k in expected}
    assert not compare(expected, actual)
    for name in expected:
        changed = dict(actual)
        changed[name] ^= 1
        problems = compare(expected, changed)
        assert len(problems) == 1 and problems[0].startswith(name), f"change of {name} not found"
        del changed[name]
        assert compare(expected, changed) == [f"{name} missing from the header"]
    print(f"each of {len(expected)} values is caught when changed or removed")


# Header masks of the fields that the specification's register tables list, in the order of
# the table cells
SPEC_FIELDS = {
    "STICKY": ["BDF_STICKY_DONE", "BDF_STICKY_FAIL", "BDF_STICKY_ABORTED", "BDF_STICKY_TIMEOUT",
               "BDF_STICKY_CONFIG_ERROR", "BDF_STICKY_HANDSHAKE_TIMEOUT",
               "BDF_STICKY_MEM_REPAIRED", "BDF_STICKY_STREAM_ERROR", "BDF_STICKY_THERMAL"],
    "IRQ_EN": ["BDF_STICKY_MASK"],
    "ERROR_INFO": ["BDF_ERROR_CODE_MASK", "BDF_ERROR_SESSION_MASK", "BDF_ABORT_SOURCE_MASK"],
    "STREAM_CTRL": ["BDF_STREAM_SOURCE", "BDF_STREAM_NODE_EN"],
    "STREAM_NODE": ["BDF_STREAM_RX_EN", "BDF_STREAM_TX_EN", "BDF_STREAM_PACKET_MASK",
                    "BDF_STREAM_OFFSET_MASK"],
    "STREAM_STATUS": ["BDF_STREAM_OVERRUN", "BDF_STREAM_IN_STEP", "BDF_STREAM_NODE_ON"],
    "STREAM_RX_COUNT": ["BDF_STREAM_COUNT_MASK"],
    "STREAM_TX_COUNT": ["BDF_STREAM_COUNT_MASK"],
    "THR_CTRL": ["BDF_THR_ENABLE", "BDF_THR_SUPPLY_LEVEL_MASK", "BDF_THR_GAP_1_MASK",
                 "BDF_THR_GAP_2_MASK", "BDF_THR_MAX_AGE_MASK"],
    "THR_TH_LOW": ["BDF_THR_TH_1_MASK", "BDF_THR_TH_2_MASK"],
    "THR_TH_HIGH": ["BDF_THR_TH_3_MASK", "BDF_THR_TH_CRIT_MASK"],
    "THR_HOLD": ["BDF_THR_HYST_MASK", "BDF_THR_SUPPLY_HOLD_MASK"],
    "THR_STATUS": ["BDF_THR_CODE_MASK", "BDF_THR_FLAGS_MASK", "BDF_THR_CRITICAL", "BDF_THR_WARN",
                   "BDF_THR_SUPPLY_ON", "BDF_THR_VALID", "BDF_THR_STALE", "BDF_THR_LEVEL_MASK",
                   "BDF_THR_CRIT_REQ"],
    "THR_RUN": ["BDF_THR_MAX_LEVEL_MASK", "BDF_THR_THROTTLED"],
    "THR_ADDED": ["BDF_THR_ADDED_MASK"],
}
BIT_RANGE = re.compile(r"\[(\d+)(?::(\d+))?\]")


def parse_register_rows(path, names):
    """Return {register: (address, [field masks])} from the specification's register tables."""
    text = path.read_text()
    rows = {}
    for name in names:
        found = re.findall(
            r"\* - (0x[0-9A-Fa-f]+)\s*\n\s*- ``" + name + r"``\s*\n"
            r"\s*- (?:RO|RW|RW1C|WO)\s*\n\s*- [^\n]+\n\s*- ([^\n]+)",
            text,
        )
        assert len(found) == 1, f"{name}: {len(found)} register rows in the specification"
        address, cell = found[0]
        masks = []
        for high, low in BIT_RANGE.findall(cell):
            low = int(low) if low else int(high)
            masks.append(mask(int(high) - low + 1, low))
        assert masks, f"fields of {name} not understood: {cell!r}"
        rows[name] = (int(address, 16), masks)
    return rows


def test_header_matches_specification_fields(header_values):
    """Register addresses and field positions of the specification against the header."""
    rows = parse_register_rows(INTERFACE, SPEC_FIELDS)
    problems = []
    for name, (address, masks) in rows.items():
        print(f"{name} at {address:#06x}: {len(masks)} fields in the specification")
        header_address = header_values.get(f"BDF_{name}")
        if header_address != address:
            problems.append(f"BDF_{name} is {header_address}, the specification gives "
                            f"{address:#06x}")
        fields = SPEC_FIELDS[name]
        if len(masks) != len(fields):
            problems.append(f"{name}: {len(masks)} fields in the specification, "
                            f"{len(fields)} expected")
            continue
        for field, expected in zip(fields, masks):
            actual = header_values.get(field)
            if actual != expected:
                problems.append(f"{field} is {actual}, the specification gives {expected:#x}")
    assert not problems, "\n".join(problems)
