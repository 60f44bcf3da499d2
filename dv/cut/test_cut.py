# CUT fixture and capture model tests

import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

import numpy as np
import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO_ROOT))

from dv.model import cut_sim  # noqa: E402
from dv.model.cut_sim import ONE, X, ZERO  # noqa: E402

CUT_DIR = REPO_ROOT / "dv" / "cut"
TB_SOURCES = [
    CUT_DIR / "tb_cut_scan.v",
    CUT_DIR / "bdf_sweep_cut.v",
    CUT_DIR / "bdf_cut_scan_chains.v",
]


def progress(message):
    print(f"[test_cut] {message}", flush=True)


def work_dir():
    path = cut_sim.build_dir() / "cut"
    path.mkdir(parents=True, exist_ok=True)
    return path


def require_tool(name):
    if shutil.which(name) is None:
        pytest.fail(f"{name} is not on PATH")


# Icarus scan driver


def compile_tb(name, params, sources):
    require_tool("iverilog")
    output = work_dir() / f"{name}.vvp"

    # Compile under a name of this process and rename, because tests on other workers
    # may compile and run the same configuration at the same time
    partial = output.with_suffix(f".{os.getpid()}.vvp")
    command = ["iverilog", "-g2005", "-s", "tb_cut_scan", "-o", str(partial), f"-I{CUT_DIR}"]
    for key, value in params.items():
        command.append(f"-Ptb_cut_scan.{key}={value}")
    command += [str(s) for s in sources]
    subprocess.run(command, check=True)
    os.replace(partial, output)
    return output


def hex_rows(bits):
    """Format rows of a [rows, width] 0/1 array as hex words, bit 0 last."""
    packed = np.packbits(bits.astype(np.uint8), axis=1, bitorder="little")
    return [row[::-1].tobytes().hex() for row in packed]


def run_scan(vvp, chain_lengths, max_chain_len, loads, schedule, tp_ctrl_en=0, tp_obs_en=0,
             x_src=None, tag="run", iso=0):
    """Load, capture and unload every pattern through si/so in Icarus.

    loads is [patterns, cells] of 0/1. x_src is None for X or one int per
    pattern. iso is the mask of isolated domains. Returns the unloaded
    responses [patterns, cells] in {0, 1, X}.
    """
    chain_lengths = np.asarray(chain_lengths)
    num_chains = len(chain_lengths)
    offsets = cut_sim.chain_offsets(chain_lengths)
    cell_chain = np.repeat(np.arange(num_chains), chain_lengths)
    cell_position = np.arange(int(chain_lengths.sum())) - offsets[cell_chain]
    patterns = loads.shape[0]
    length = max_chain_len

    # Shift t presents cell L-1-t of every chain long enough to hold it
    depth = length - 1 - np.arange(length)
    valid = depth[:, np.newaxis] < chain_lengths[np.newaxis, :]
    gather = np.where(valid, offsets[np.newaxis, :] + depth[:, np.newaxis], 0)

    lines = ["M 1", "R 0", f"I {iso:x}", f"T {tp_ctrl_en:x} {tp_obs_en:x}"]
    for pattern in range(patterns):
        si_bits = np.where(valid, loads[pattern][gather], 0)
        lines += [f"S {word}" for word in hex_rows(si_bits)]
        if x_src is None:
            lines.append("U")
        else:
            lines.append(f"X {int(x_src[pattern]) & 0xff:x}")
        for slot in schedule:
            mask = sum(1 << d for d in set(slot))
            lines.append(f"C {mask:x}")
    lines += ["S 0"] * length
    lines.append("Q")

    directory = work_dir()
    command_file = directory / f"{tag}.cmd"
    output_file = directory / f"{tag}.out"
    command_file.write_text("\n".join(lines) + "\n")
    if output_file.exists():
        output_file.unlink()
    require_tool("vvp")
    result = subprocess.run(["vvp", "-n", str(vvp), f"+cmd={command_file}", f"+out={output_file}"],
                            capture_output=True, text=True, timeout=600)
    if result.returncode != 0 or "ERROR" in result.stdout:
        pytest.fail(f"vvp failed:\n{result.stdout}\n{result.stderr}")

    rows = output_file.read_text().split()
    end = rows.index("END")
    shifts = int(rows[end + 1])
    so_rows = rows[:end]
    expected_shifts = (patterns + 1) * length
    assert shifts == expected_shifts and len(so_rows) == expected_shifts, \
        f"testbench ran {shifts} shifts and wrote {len(so_rows)} rows, expected {expected_shifts}"

    # Turn the so characters into {0, 1, X}, chain c is character width-1-c
    text = np.frombuffer("".join(so_rows).encode(), dtype=np.uint8).reshape(len(so_rows), -1)
    assert text.shape[1] == num_chains
    so = np.full(text.shape, X, dtype=np.uint8)
    so[text == ord("0")] = ZERO
    so[text == ord("1")] = ONE
    so = so[:, ::-1]

    # Cell i of a chain leaves at shift len-1-i of the next load
    row = chain_lengths[cell_chain] - 1 - cell_position
    responses = np.empty(loads.shape, dtype=np.uint8)
    for pattern in range(patterns):
        responses[pattern] = so[(pattern + 1) * length + row, cell_chain]
    return responses


def compare(expected, observed, what):
    mismatch = np.argwhere(expected != observed)
    if len(mismatch):
        pattern, cell = mismatch[0]
        pytest.fail(f"{what}: {len(mismatch)} mismatches, first at pattern {pattern} cell {cell}: "
                    f"expected {expected[pattern, cell]}, got {observed[pattern, cell]}")


# Sweep CUT against its Python model

SWEEP_CASES = {
    "small": dict(NUM_CHAINS=3, MAX_CHAIN_LEN=5, NUM_DOMAINS=2, NUM_TP_CTRL=2, NUM_TP_OBS=0,
                  UNEQUAL=1, X_CELL=1),
    "two_cells": dict(NUM_CHAINS=1, MAX_CHAIN_LEN=2, NUM_DOMAINS=1, NUM_TP_CTRL=0, NUM_TP_OBS=0,
                      UNEQUAL=0, X_CELL=1),
    "wide": dict(NUM_CHAINS=512, MAX_CHAIN_LEN=16, NUM_DOMAINS=8, NUM_TP_CTRL=7, NUM_TP_OBS=3,
                 UNEQUAL=1, X_CELL=1),
    "long": dict(NUM_CHAINS=3, MAX_CHAIN_LEN=4096, NUM_DOMAINS=3, NUM_TP_CTRL=1, NUM_TP_OBS=1,
                 UNEQUAL=1, X_CELL=1),
    "stuck": dict(NUM_CHAINS=3, MAX_CHAIN_LEN=5, NUM_DOMAINS=2, NUM_TP_CTRL=2, NUM_TP_OBS=0,
                  UNEQUAL=1, X_CELL=1, FAULT_CELL=6, FAULT_VALUE=1),
}

# Case, X source mode, patterns and pulse schedule
SWEEP_RUNS = [
    ("small", "x", 12, [[0], [1], [0, 1], [1]]),
    ("small", "random", 12, [[1], [0, 1], [0]]),
    ("two_cells", "x", 8, [[0], [0], [0]]),
    ("wide", "random", 3, [[0, 3], [1], [2, 5, 7], [0, 1, 2, 3, 4, 5, 6, 7], [6], [4]]),
    ("long", "x", 1, [[2], [0, 1], [2]]),
    ("stuck", "x", 12, [[0], [1], [0, 1], [1]]),
]


@pytest.mark.parametrize("case,x_mode,patterns,schedule", SWEEP_RUNS,
                         ids=[f"{run[0]}-{run[1]}" for run in SWEEP_RUNS])
def test_sweep_cut_matches_model(case, x_mode, patterns, schedule):
    params = SWEEP_CASES[case]
    model = cut_sim.SweepCutModel(
        params["NUM_CHAINS"], params["MAX_CHAIN_LEN"], params["NUM_DOMAINS"],
        params["NUM_TP_CTRL"], params["NUM_TP_OBS"], params["UNEQUAL"], params["X_CELL"],
        params.get("FAULT_CELL", -1), params.get("FAULT_VALUE", 0))
    progress(f"sweep {case}/{x_mode}: {model.num_chains} chains, {model.num_cells} cells, "
             f"lengths {model.chain_lengths.min()}..{model.chain_lengths.max()}")
    started = time.time()
    vvp = compile_tb(f"sweep_{case}", dict(REF=0, **params), TB_SOURCES)

    # Draw loads, enables and X source values
    rng = np.random.default_rng(len(case) * 101 + len(x_mode))
    loads = rng.integers(0, 2, size=(patterns, model.num_cells), dtype=np.uint8)
    tp_ctrl_en = int(rng.integers(0, 2**max(1, params["NUM_TP_CTRL"])))
    x_src = None if x_mode == "x" else rng.integers(0, 256, size=patterns)

    observed = run_scan(vvp, model.chain_lengths, params["MAX_CHAIN_LEN"], loads, schedule,
                        tp_ctrl_en=tp_ctrl_en, x_src=x_src, tag=f"sweep_{case}_{x_mode}")
    expected = np.concatenate([
        model.capture(loads[p:p + 1], schedule, tp_ctrl_en,
                      None if x_src is None else int(x_src[p]))
        for p in range(patterns)])
    compare(expected, observed, f"sweep {case}")

    # Confirm that the stuck cell differs from the fault-free capture somewhere
    if params.get("FAULT_CELL", -1) >= 0:
        free = cut_sim.SweepCutModel(
            params["NUM_CHAINS"], params["MAX_CHAIN_LEN"], params["NUM_DOMAINS"],
            params["NUM_TP_CTRL"], params["NUM_TP_OBS"], params["UNEQUAL"], params["X_CELL"])
        fault_free = np.concatenate([free.capture(loads[p:p + 1], schedule, tp_ctrl_en, None)
                                     for p in range(patterns)])
        differ = np.flatnonzero((fault_free != expected).any(axis=0))
        assert params["FAULT_CELL"] in differ, "the planted fault never changes its cell"

    x_cells = np.flatnonzero((expected == X).any(axis=0))
    if x_mode == "x":
        assert list(x_cells) == [model.num_cells - 1], f"X cells {x_cells}"
    else:
        assert len(x_cells) == 0
    changed = (observed != loads).mean()
    progress(f"sweep {case}/{x_mode}: {patterns} patterns match, {changed:.1%} of cells changed, "
             f"{time.time() - started:.1f} s")


def sweep_capture_isolated(lengths, num_domains, num_tp_ctrl, load, schedule, tp_ctrl_en,
                           x_value, iso):
    """Sweep capture written from the fixture's rule, with isolated domains.

    A chain's neighbour term from the head of the next chain is 0 while
    either chain's domain is isolated and the two domains differ.
    """
    num_chains = len(lengths)
    offsets = np.concatenate([[0], np.cumsum(lengths)[:-1]])
    state = [list(load[offsets[c]:offsets[c] + lengths[c]]) for c in range(num_chains)]
    for slot in schedule:
        previous = [list(chain) for chain in state]
        for chain in range(num_chains):
            domain = chain % num_domains
            if domain not in slot:
                continue
            following = (chain + 1) % num_chains
            head = previous[following][0]
            if following % num_domains != domain and (iso >> domain | iso >> (following % num_domains)) & 1:
                head = 0
            tp_bit = (tp_ctrl_en >> (chain % num_tp_ctrl)) & 1 if num_tp_ctrl else 0
            cells = previous[chain]
            for index in range(lengths[chain]):
                neighbour = cells[index - 1] if index else head
                x_bit = x_value if chain == num_chains - 1 and index == lengths[chain] - 1 else 0
                state[chain][index] = cells[index] ^ neighbour ^ tp_bit ^ x_bit
    return np.concatenate([np.array(chain, dtype=np.uint8) for chain in state])


@pytest.mark.parametrize("iso_mask", [0b001, 0b010, 0b110])
def test_sweep_cut_isolation(iso_mask):
    params = dict(SWEEP_CASES["small"], NUM_CHAINS=5, NUM_DOMAINS=3)
    model = cut_sim.SweepCutModel(5, 5, 3, 2, 0, 1, 1)
    lengths = [int(length) for length in model.chain_lengths]
    vvp = compile_tb("sweep_isolation", dict(REF=0, **params), TB_SOURCES)
    rng = np.random.default_rng(iso_mask)
    patterns = 10
    schedule = [[0], [1, 2], [0, 1, 2]]
    loads = rng.integers(0, 2, size=(patterns, model.num_cells), dtype=np.uint8)
    x_src = rng.integers(0, 256, size=patterns)
    observed = run_scan(vvp, model.chain_lengths, params["MAX_CHAIN_LEN"], loads, schedule,
                        tp_ctrl_en=0b10, x_src=x_src, tag=f"sweep_iso_{iso_mask}", iso=iso_mask)
    expected = np.stack([
        sweep_capture_isolated(lengths, 3, 2, loads[p], schedule, 0b10, int(x_src[p]) & 1, iso_mask)
        for p in range(patterns)])
    compare(expected, observed, f"sweep with isolation mask {iso_mask:#05b}")

    # Isolation must change some capture, or the check proves nothing
    free = np.stack([
        sweep_capture_isolated(lengths, 3, 2, loads[p], schedule, 0b10, int(x_src[p]) & 1, 0)
        for p in range(patterns)])
    assert (free != expected).any(), "the isolation never changed a captured cell"
    progress(f"sweep with isolation mask {iso_mask:#05b}: {patterns} patterns match the rule")


# Reference CUT

REF_SOURCES = TB_SOURCES + [CUT_DIR / name for name in (
    "bdf_ref_cut.v", "bdf_cut_chirp_seq.v", "bdf_cut_decim.v", "bdf_cut_rx_chain.v",
    "bdf_cut_cpu.v", "bdf_cut_alu.v")]


@pytest.fixture(scope="module")
def ref_sim():
    started = time.time()
    sim = cut_sim.RefCutSim()
    progress(f"reference CUT netlist loaded in {time.time() - started:.1f} s "
             f"({len(sim.circuit.cells)} cells, {sim.num_cells} scan cells)")
    return sim


def parse_vh_table(name):
    import re
    text = (CUT_DIR / "bdf_ref_cut_map.vh").read_text()
    body = text[text.index(f"{name} = {{") + len(name) + 4:]
    body = body[:body.index("};")]
    values = []
    for repeat, repeated, single in re.findall(r"\{(\d+)\{\d+'d(\d+)\}\}|\d+'d(\d+)", body):
        if single:
            values.append(int(single))
        else:
            values += [int(repeated)] * int(repeat)
    return values[::-1]


def parse_vh_value(name):
    import re
    text = (CUT_DIR / "bdf_ref_cut_map.vh").read_text()
    return int(re.search(rf"localparam integer {name} = (\d+);", text)[1])


def test_ref_map_matches_rtl():
    ref_map = cut_sim.ref_cut_map()
    lengths = parse_vh_table("REF_CHAIN_LEN")
    domains = parse_vh_table("REF_CHAIN_DOMAIN")
    assert lengths == ref_map["chain_lengths"]
    assert domains == ref_map["chain_domains"]
    assert len(lengths) == ref_map["num_chains"] == 64
    assert max(lengths) == ref_map["max_chain_len"] == 128
    assert sum(lengths) == ref_map["num_cells"]

    # Each domain's chains hold exactly its blocks' state
    widths = {
        0: parse_vh_value("CHIRP_STATE_WIDTH"),
        1: parse_vh_value("RX_STATE_WIDTH") * parse_vh_value("RX_CHANNELS")
        + parse_vh_value("RX_CTRL_STATE_WIDTH"),
        2: parse_vh_value("CPU_STATE_WIDTH"),
    }
    for domain, width in widths.items():
        assert sum(l for l, d in zip(lengths, domains) if d == domain) == width, domain
    assert 3 not in domains
    progress(f"reference map: {sum(lengths)} cells, chains {min(lengths)}..{max(lengths)}, "
             f"domain cells {widths}")


def test_fixtures_lint_clean():
    require_tool("verilator")
    runs = {
        "reference": ["--top-module", "bdf_ref_cut"] + [str(s) for s in REF_SOURCES[1:]],
        "sweep": ["--top-module", "bdf_sweep_cut", "-GNUM_CHAINS=9", "-GUNEQUAL=1", "-GX_CELL=1",
                  str(CUT_DIR / "bdf_sweep_cut.v"), str(CUT_DIR / "bdf_cut_scan_chains.v")],
    }
    for name, arguments in runs.items():
        result = subprocess.run(["verilator", "--lint-only", "-Wall", f"-I{CUT_DIR}"] + arguments,
                                capture_output=True, text=True)
        assert result.returncode == 0, f"{name} lint:\n{result.stderr}"
        progress(f"{name} fixture is lint clean")


def test_ref_netlist_stitching(ref_sim):
    assert ref_sim.num_cells == cut_sim.ref_cut_map()["num_cells"]
    errors = ref_sim.shift_check()
    progress(f"one shift cycle through the netlist: {errors} cells off their named position")
    assert errors == 0


@pytest.mark.parametrize("schedule", [[[0, 1, 2]], [[0], [1], [2], [0, 1, 2], [1]]],
                         ids=["once", "repeated"])
def test_ref_x_cells(ref_sim, schedule):
    always, sometimes = ref_sim.find_x_cells(schedule)
    expected = cut_sim.ref_x_cells()
    progress(f"X cells for {schedule}: {[int(c) for c in always]}")
    assert list(always) == expected
    assert list(sometimes) == expected, "X reaches cells that are known in other patterns"


def test_ref_domains():
    """Isolation, per-domain reset and mission workload of the reference CUT in Icarus."""
    require_tool("iverilog")
    started = time.time()
    output = work_dir() / "ref_domains.vvp"
    partial = output.with_suffix(f".{os.getpid()}.vvp")
    sources = [CUT_DIR / "tb_cut_domains.v"] + REF_SOURCES[2:]
    subprocess.run(["iverilog", "-g2005", "-s", "tb_cut_domains", "-o", str(partial),
                    f"-I{CUT_DIR}"] + [str(source) for source in sources], check=True)
    os.replace(partial, output)
    require_tool("vvp")
    result = subprocess.run(["vvp", "-n", str(output)], capture_output=True, text=True,
                            timeout=600)
    lines = [line for line in result.stdout.splitlines() if line.startswith("tb_cut_domains:")]
    for line in lines:
        progress(line.partition(": ")[2])
    passed = [line for line in lines if ": PASS " in line]
    failed = [line for line in lines if ": FAIL " in line]
    assert result.returncode == 0 and lines and lines[-1].startswith("tb_cut_domains: DONE"), \
        f"the domain testbench did not finish:\n{result.stdout[-2000:]}\n{result.stderr[-2000:]}"
    assert not failed, f"{len(failed)} domain checks failed, first: {failed[0]}"
    # Two checks after reset, then five isolation and six reset checks for each of three domains
    assert len(passed) == 2 + 3 * 11, f"{len(passed)} domain checks passed, expected 35"
    progress(f"reference CUT domain checks: {len(passed)} passed, {time.time() - started:.1f} s")


@pytest.mark.parametrize("domain", [0, 1, 2])
def test_ref_isolated_domain_capture(ref_sim, domain):
    """kyupy capture of one isolated domain with every other cell X: no X gets past a clamp."""
    from dv.model.adapters import REF_TP_CTRL_DOMAIN, REF_TP_OBS_DOMAIN

    ref_map = cut_sim.ref_cut_map()
    cell_domain = np.repeat(ref_map["chain_domains"], ref_map["chain_lengths"])
    own = cell_domain == domain
    x_cells = [c for c in cut_sim.ref_x_cells() if own[c]]
    ctrl = [bit for bit, d in enumerate(REF_TP_CTRL_DOMAIN) if d == domain]
    obs = [bit for bit, d in enumerate(REF_TP_OBS_DOMAIN) if d == domain]
    all_ctrl = sum(1 << bit for bit in ctrl)
    all_obs = sum(1 << bit for bit in obs)

    # Load the domain at random and every other cell with X
    rng = np.random.default_rng(40 + domain)
    loads = rng.integers(0, 2, size=(256, ref_map["num_cells"]), dtype=np.uint8)
    loads[:, ~own] = X

    # Try no points, each control enable alone, then every point of the domain
    cases = [(0, 0, 1)] + [(1 << bit, 0, 1) for bit in ctrl] + [(all_ctrl, all_obs, 2)]
    started = time.time()
    leaks = []
    for tp_ctrl_en, tp_obs_en, pulses in cases:
        responses = ref_sim.capture(loads, [[domain]] * pulses, tp_ctrl_en, tp_obs_en,
                                    domain=domain)
        unknown = np.flatnonzero((responses == X).any(axis=0) & own)
        leaked = [int(c) for c in unknown if c not in x_cells]
        if leaked:
            leaks.append(f"tp_ctrl_en {tp_ctrl_en:#06x}, tp_obs_en {tp_obs_en:#06x}: "
                         f"{len(leaked)} cells, first at chain {ref_sim.cell_chain[leaked[0]]}, "
                         f"cell {leaked[0] - ref_sim.offsets[ref_sim.cell_chain[leaked[0]]]}")
        assert (responses[:, x_cells] == X).all(), "an X cell of the domain captured a known value"
    progress(f"domain {domain} isolated, {len(cases)} point settings, 256 loads: "
             f"{len(leaks)} with X past a clamp, {time.time() - started:.1f} s")
    assert not leaks, f"X from another domain reaches domain {domain}: " + "; ".join(leaks)


REF_PARAMS = dict(REF=1, NUM_CHAINS=64, MAX_CHAIN_LEN=128, NUM_DOMAINS=4, NUM_TP_CTRL=16,
                  NUM_TP_OBS=16)


@pytest.mark.parametrize("schedule,tp_ctrl_en,tp_obs_en", [
    ([[0], [2], [0, 2], [2]], 0x0000, 0x0000),
    ([[2], [0], [0, 2]], 0xA5C3, 0x5AF0),
    ([[1], [0, 1, 2], [1]], 0xFFFF, 0xFFFF),
], ids=["two_domains", "two_domains_tp", "all_domains_tp"])
def test_ref_capture_matches_icarus(ref_sim, schedule, tp_ctrl_en, tp_obs_en):
    ref_map = cut_sim.ref_cut_map()
    started = time.time()
    vvp = compile_tb("ref_cut", REF_PARAMS, REF_SOURCES)
    rng = np.random.default_rng(tp_ctrl_en + 17)
    patterns = 4
    loads = rng.integers(0, 2, size=(patterns, ref_map["num_cells"]), dtype=np.uint8)

    observed = run_scan(vvp, ref_map["chain_lengths"], ref_map["max_chain_len"], loads, schedule,
                        tp_ctrl_en=tp_ctrl_en, tp_obs_en=tp_obs_en, x_src=None,
                        tag=f"ref_{tp_ctrl_en:04x}")
    expected = ref_sim.capture(loads, schedule, tp_ctrl_en, tp_obs_en)
    compare(expected, observed, "reference CUT kyupy against Icarus")
    # X cells of domains left out of the schedule hold their loaded values
    pulsed = set(d for slot in schedule for d in slot)
    cell_domain = np.repeat(ref_map["chain_domains"], ref_map["chain_lengths"])
    x_cells = np.flatnonzero((observed == X).any(axis=0))
    assert list(x_cells) == [c for c in cut_sim.ref_x_cells() if cell_domain[c] in pulsed]
    progress(f"reference CUT {schedule}: {patterns} patterns match Icarus, "
             f"{(observed != loads).mean():.1%} of cells changed, {time.time() - started:.1f} s")


def test_ref_response_statistics(ref_sim):
    rng = np.random.default_rng(2024)
    ref_map = cut_sim.ref_cut_map()
    loads = rng.integers(0, 2, size=(1024, ref_map["num_cells"]), dtype=np.uint8)
    for schedule in ([[0, 1, 2]], [[0], [1], [2]]):
        responses = ref_sim.capture(loads, schedule)
        known = responses != X
        x_fraction = (~known).all(axis=0).mean()
        toggle = ((responses != loads) & known).sum() / known.sum()
        ones = (responses == ONE).sum() / known.sum()
        progress(f"1,024 random loads, slots {schedule}: X cells {x_fraction:.3%}, "
                 f"captured value differs from load {toggle:.2%}, ones {ones:.2%}")
        assert x_fraction == len(cut_sim.ref_x_cells()) / ref_map["num_cells"]
        assert 0.0 < toggle < 1.0

    # Time a full session of patterns
    loads = rng.integers(0, 2, size=(8192, ref_map["num_cells"]), dtype=np.uint8)
    started = time.time()
    ref_sim.capture(loads, [[0], [1], [2]])
    elapsed = time.time() - started
    progress(f"8,192 patterns x {ref_map['num_cells']} cells, three slots: {elapsed:.1f} s")
    assert elapsed < 60


# kyupy flow against the sweep model

def test_sweep_netlist_matches_model():
    params = dict(NUM_CHAINS=5, MAX_CHAIN_LEN=9, NUM_DOMAINS=3, NUM_TP_CTRL=3, NUM_TP_OBS=0,
                  UNEQUAL=1, X_CELL=1)
    model = cut_sim.SweepCutModel(5, 9, 3, 3, 0, 1, 1)
    sim = cut_sim.CutSim(cut_sim.sweep_cut_netlist(**params), model.chain_lengths,
                         model.chain_domains, batch=256)
    assert sim.shift_check() == 0
    rng = np.random.default_rng(11)
    loads = rng.integers(0, 2, size=(200, model.num_cells), dtype=np.uint8)
    for schedule, tp_ctrl_en in (([[0], [1, 2], [0, 1, 2]], 0b101), ([[2], [2], [1]], 0b010)):
        expected = model.capture(loads, schedule, tp_ctrl_en)
        observed = sim.capture(loads, schedule, tp_ctrl_en)
        compare(expected, observed, f"sweep netlist {schedule}")
    progress(f"sweep netlist in kyupy matches the Python model ({model.num_cells} cells)")


# Fault simulation against kyupy's own fault injection

def kyupy_faulty_state(cut, loads, schedule, tp_ctrl_en, site, kind):
    """Final flop planes with a fault injected by kyupy's 4-valued kernel.

    Every frame runs the whole circuit. For a transition fault the site's
    operation is evaluated again without injection after each frame, which
    gives the settled value that the next frame launches from.
    """
    from kyupy import logic_sim
    sim = logic_sim.LogicSim4V(cut.circuit, sims=len(loads), c_reuse=False, strip_forks=False)
    kernel = getattr(logic_sim.c_prop_4v_cpu, "py_func", logic_sim.c_prop_4v_cpu)
    nbytes = sim.c.shape[-1]
    full = np.full(nbytes, 0xFF, dtype=np.uint8)
    inputs = cut._port_inputs(ZERO, tp_ctrl_en, 0, None)
    pi_planes = cut.fault_sim()._input_planes(inputs, nbytes)
    value, known = cut_sim.to_planes(loads)
    state = cut_sim._pack_planes(value[:, cut.flop_cell].T, known[:, cut.flop_cell].T, nbytes)
    flop_domain = cut.cell_domain[cut.flop_cell]
    site_op = int(np.flatnonzero(sim.ops[:, 1] == site)[0]) if site >= 0 else -1
    settled = None
    for index, slot in enumerate(schedule):
        sim.c[sim.pi_c_locs] = pi_planes
        sim.c[sim.ppi_c_locs] = state
        if kind in ("sa0", "sa1"):
            kernel(sim.ops, sim.c_locs, sim.c, site, full, int(kind == "sa1"), sim.tmp_idx,
                   sim.tmp2_idx)
        elif kind in ("str", "stf") and index > 0:
            mask = ~settled[0] if kind == "str" else settled[1].copy()
            kernel(sim.ops, sim.c_locs, sim.c, site, mask, int(kind == "stf"), sim.tmp_idx,
                   sim.tmp2_idx)
        else:
            kernel(sim.ops, sim.c_locs, sim.c, -1, full, 2, sim.tmp_idx, sim.tmp2_idx)
        captured = sim.c[sim.ppo_c_locs].copy()
        if site_op >= 0 and kind in ("str", "stf"):
            kernel(sim.ops[site_op:site_op + 1], sim.c_locs, sim.c, -1, full, 2, sim.tmp_idx,
                   sim.tmp2_idx)
            settled = sim.c[sim.c_locs[site]].copy()
        update = np.isin(flop_domain, slot)
        state = state.copy()
        state[update] = captured[update]
    return state


def test_fault_sim_matches_kyupy_injection():
    params = dict(NUM_CHAINS=5, MAX_CHAIN_LEN=9, NUM_DOMAINS=3, NUM_TP_CTRL=3, NUM_TP_OBS=0,
                  UNEQUAL=1, X_CELL=1)
    model = cut_sim.SweepCutModel(5, 9, 3, 3, 0, 1, 1)
    cut = cut_sim.CutSim(cut_sim.sweep_cut_netlist(**params), model.chain_lengths,
                         model.chain_domains, batch=64)
    rng = np.random.default_rng(21)
    loads = rng.integers(0, 2, size=(40, model.num_cells), dtype=np.uint8)
    schedule = [[0], [1, 2], [0, 1, 2]]
    started = time.time()
    report = cut.fault_sim().run(loads, schedule, tp_ctrl_en=0b101, sample=60, seed=5,
                                 screen=64, batch=64)

    # Detection by capture, recomputed from kyupy's injection
    good = kyupy_faulty_state(cut, loads, schedule, 0b101, -1, "sa0")
    good_known = ~(good[:, 0] ^ good[:, 1])
    expected = []
    for site, kind in zip(report["fault_site"], report["fault_kind"]):
        faulty = kyupy_faulty_state(cut, loads, schedule, 0b101, int(site), cut_sim.FAULT_KINDS[kind])
        both_known = good_known & ~(faulty[:, 0] ^ faulty[:, 1])
        differ = np.unpackbits((faulty[:, 1] ^ good[:, 1]) & both_known, axis=-1,
                               bitorder="little")[:, :len(loads)]
        expected.append(bool(differ.any()))
    expected = np.array(expected)

    # Shift-cycle credit only adds stuck-at faults
    detected = report["detected"]
    extra = detected & ~expected
    assert not np.any(expected & ~detected), "fault simulator missed faults kyupy detects"
    assert np.all(report["fault_kind"][extra] < 2), "transition faults credited without capture"
    assert int(extra.sum()) == report["stuck_at_by_shift"]
    progress(f"fault simulator agrees with kyupy injection on {len(expected)} faults "
             f"({int(expected.sum())} detected by capture, {int(extra.sum())} by shifting), "
             f"{time.time() - started:.1f} s")


def test_fault_kernel_matches_numpy(ref_sim):
    rng = np.random.default_rng(14)
    loads = rng.integers(0, 2, size=(300, ref_sim.num_cells), dtype=np.uint8)
    masks = np.ones(loads.shape, dtype=bool)
    masks[:, cut_sim.ref_x_cells()] = False
    masks[::3, :200] = False
    schedule = [[0], [1, 2], [0, 1, 2]]
    fault_sim = ref_sim.fault_sim()
    reports = {}
    for engine in ("kernel", "python"):
        started = time.time()
        reports[engine] = fault_sim.run(loads, schedule, masks, 0x00FF, 0xFF00, sample=60,
                                        seed=9, screen=64, batch=128, engine=engine)
        progress(f"{engine} engine: {int(reports[engine]['detected'].sum())} of "
                 f"{len(reports[engine]['detected'])} faults, {time.time() - started:.1f} s")
    assert np.array_equal(reports["kernel"]["fault_site"], reports["python"]["fault_site"])
    assert np.array_equal(reports["kernel"]["detected"], reports["python"]["detected"])
    assert 0 < int(reports["kernel"]["detected"].sum()) < len(reports["kernel"]["detected"])


def test_ref_fault_coverage_smoke(ref_sim):
    rng = np.random.default_rng(8)
    loads = rng.integers(0, 2, size=(256, ref_sim.num_cells), dtype=np.uint8)
    masks = np.ones(loads.shape, dtype=bool)
    masks[:, cut_sim.ref_x_cells()] = False
    started = time.time()
    stuck_at, transition = ref_sim.coverage(loads, [[0, 1, 2], [0, 1, 2]], masks, sample=100)
    elapsed = time.time() - started
    progress(f"reference CUT, 256 patterns, 100 sampled sites: stuck-at {stuck_at:.1%}, "
             f"transition {transition:.1%}, {elapsed:.1f} s")
    assert 0.0 < transition < stuck_at < 1.0


def test_ref_test_points_take_effect(ref_sim):
    fault_sim = ref_sim.fault_sim()
    rng = np.random.default_rng(33)
    # The low key byte match fires in one load of 256, so 1,024 loads can miss it
    patterns = 4096
    loads = rng.integers(0, 2, size=(patterns, ref_sim.num_cells), dtype=np.uint8)
    nbytes = patterns // 8
    state = cut_sim._pack_planes(loads[:, ref_sim.flop_cell].T.astype(bool),
                                 np.ones((ref_sim.num_cells, patterns), bool), nbytes)

    def captured(tp_ctrl_en, tp_obs_en):
        inputs = ref_sim._port_inputs(ZERO, tp_ctrl_en, tp_obs_en, None)
        frame = fault_sim.good_frame(state, fault_sim._input_planes(inputs, nbytes))
        return frame[fault_sim.flop_d]

    # Every enable alone must change some captured cell
    base = captured(0, 0)
    idle = []
    for bit in range(16):
        if np.array_equal(captured(1 << bit, 0), base):
            idle.append(f"tp_ctrl_en[{bit}]")
        if np.array_equal(captured(0, 1 << bit), base):
            idle.append(f"tp_obs_en[{bit}]")
    progress(f"test point enables without effect in {patterns} loads: {idle or 'none'}")
    assert not idle
