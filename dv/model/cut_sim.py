# CUT capture models

import os
import re
import shutil
import subprocess
import time
from pathlib import Path

import numpy as np

from dv.common.locks import exclusive

ZERO = 0
ONE = 1
X = 2

REPO_ROOT = Path(__file__).resolve().parents[2]
CUT_DIR = REPO_ROOT / "dv" / "cut"


def build_dir():
    """Return the build folder, from BDF_BUILD_DIR or <repo>/build."""
    root = os.environ.get("BDF_BUILD_DIR")
    path = Path(root) if root else REPO_ROOT / "build"
    path.mkdir(parents=True, exist_ok=True)
    return path


def chain_offsets(chain_lengths):
    """First global cell index of every chain (chain-major, head first)."""
    lengths = np.asarray(chain_lengths, dtype=np.int64)
    return np.concatenate([[0], np.cumsum(lengths)[:-1]])


def to_planes(state):
    """Split a {0, 1, X} array into value and known bit planes."""
    state = np.asarray(state, dtype=np.uint8)
    if np.any(state > X):
        raise ValueError("state values must be 0, 1 or 2 (X)")
    return state == ONE, state != X


def from_planes(value, known):
    return np.where(known, value.astype(np.uint8), np.uint8(X)).astype(np.uint8)


def _slot_domains(slot):
    domains = {slot} if isinstance(slot, (int, np.integer)) else set(slot)
    return sorted(int(d) for d in domains)


# Sweep CUT reference


def sweep_chain_length(chain, max_chain_len, unequal):
    if not unequal or chain == 0:
        return max_chain_len
    step = -(-max_chain_len // 8)
    return max(2, max_chain_len - (chain % 4) * step)


class SweepCutModel:
    """Capture function of bdf_sweep_cut, written from its description."""

    def __init__(self, num_chains, max_chain_len, num_domains, num_tp_ctrl=1,
                 num_tp_obs=1, unequal=0, x_cell=0, fault_cell=-1, fault_value=0):
        self.num_chains = num_chains
        self.max_chain_len = max_chain_len
        self.num_domains = num_domains
        self.num_tp_ctrl = num_tp_ctrl
        self.num_tp_obs = num_tp_obs
        self.unequal = unequal
        self.x_cell = x_cell
        self.chain_lengths = np.array(
            [sweep_chain_length(c, max_chain_len, unequal) for c in range(num_chains)])
        self.chain_domains = np.arange(num_chains) % num_domains
        self.offsets = chain_offsets(self.chain_lengths)
        self.num_cells = int(self.chain_lengths.sum())

        # Per-cell chain, position and left neighbour
        self.cell_chain = np.repeat(np.arange(num_chains), self.chain_lengths)
        self.cell_position = np.arange(self.num_cells) - self.offsets[self.cell_chain]
        self.cell_domain = self.chain_domains[self.cell_chain]
        self.neighbour = np.arange(self.num_cells) - 1
        heads = self.offsets
        next_heads = self.offsets[(np.arange(num_chains) + 1) % num_chains]
        self.neighbour[heads] = next_heads
        self.x_index = self.num_cells - 1 if x_cell else None

        # Planted fault: one cell's functional input stuck at fault_value
        if fault_cell >= self.num_cells:
            raise ValueError(f"fault cell {fault_cell} is past the {self.num_cells} cells")
        self.fault_cell = fault_cell if fault_cell >= 0 else None
        self.fault_value = fault_value & 1

    def capture(self, load_state, pulse_schedule, tp_ctrl_en=0, x_src=None, domain=None):
        """Apply the pulse schedule to load_state [patterns, cells].

        tp_ctrl_en is a bit mask. x_src is None for X, an int for one value
        in every pattern, an int array with one value per pattern, or an int
        array [patterns, slots] with one value per capture slot.
        domain is None in a whole-chip run. In a run of one domain it names
        the isolated domain, and a neighbour value that crosses into or out
        of it reads 0. Returns the captured state with values 0, 1 and 2 (X).
        """
        value, known = to_planes(load_state)
        patterns = value.shape[0]
        if value.shape[1] != self.num_cells:
            raise ValueError(f"expected {self.num_cells} cells, got {value.shape[1]}")
        if self.num_tp_ctrl > 0:
            tp_value = int(tp_ctrl_en)
            tp_bits = np.array([(tp_value >> int(index)) & 1
                                for index in self.cell_chain % self.num_tp_ctrl], dtype=np.int64)
        else:
            tp_bits = np.zeros(self.num_cells, dtype=np.int64)
        tp_bits = tp_bits.astype(bool)[np.newaxis, :]
        x_value, x_known = self.x_planes(x_src, patterns, len(pulse_schedule))

        # Clamp the values that cross the isolated domain's boundary
        crossing = self.cell_domain != self.cell_domain[self.neighbour]
        if domain is not None:
            crossing &= (self.cell_domain == domain) | (self.cell_domain[self.neighbour] == domain)
        else:
            crossing[:] = False

        for index, slot in enumerate(pulse_schedule):
            domains = _slot_domains(slot)
            update = np.isin(self.cell_domain, domains)
            neighbour_value = np.where(crossing, False, value[:, self.neighbour])
            neighbour_known = np.where(crossing, True, known[:, self.neighbour])
            d_value = value ^ neighbour_value ^ tp_bits
            d_known = known & neighbour_known
            if self.x_index is not None:
                d_value[:, self.x_index] ^= x_value[:, index]
                d_known[:, self.x_index] &= x_known[:, index]
            if self.fault_cell is not None:
                d_value[:, self.fault_cell] = bool(self.fault_value)
                d_known[:, self.fault_cell] = True
            value = np.where(update[np.newaxis, :], d_value, value)
            known = np.where(update[np.newaxis, :], d_known, known)
        return from_planes(value, known)

    @staticmethod
    def x_planes(x_src, patterns, slots):
        """Value and known planes [patterns, slots] of the X source at each capture slot."""
        if x_src is None:
            return np.zeros((patterns, slots), dtype=bool), np.zeros((patterns, slots), dtype=bool)
        values = np.asarray(x_src)
        if values.ndim == 2:
            if values.shape != (patterns, slots):
                raise ValueError(f"x_src has shape {values.shape}, expected "
                                 f"({patterns}, {slots})")
        else:
            values = np.broadcast_to(values, (patterns,))[:, np.newaxis]
            values = np.broadcast_to(values, (patterns, slots))
        return (values & 1).astype(bool), np.ones((patterns, slots), dtype=bool)


# Gate-level capture simulation with kyupy

KYUPY_CELLS = r"""
BUF1  input(i0)          output(o) o=BUF1(i0)           ;
INV1  input(i0)          output(o) o=INV1(i0)           ;
AND2  input(i0,i1)       output(o) o=AND2(i0,i1)        ;
NAND2 input(i0,i1)       output(o) o=NAND2(i0,i1)       ;
OR2   input(i0,i1)       output(o) o=OR2(i0,i1)         ;
NOR2  input(i0,i1)       output(o) o=NOR2(i0,i1)        ;
XOR2  input(i0,i1)       output(o) o=XOR2(i0,i1)        ;
XNOR2 input(i0,i1)       output(o) o=XNOR2(i0,i1)       ;
MUX21 input(i0,i1,i2)    output(o) o=MUX21(i0,i1,i2)    ;
AOI21 input(i0,i1,i2)    output(o) o=AOI21(i0,i1,i2)    ;
OAI21 input(i0,i1,i2)    output(o) o=OAI21(i0,i1,i2)    ;
AOI22 input(i0,i1,i2,i3) output(o) o=AOI22(i0,i1,i2,i3) ;
OAI22 input(i0,i1,i2,i3) output(o) o=OAI22(i0,i1,i2,i3) ;
DFF   input(D,CLK)       output(Q) Q=DFF(D,CLK)         ;
DFFR  input(D,RN,CLK)    output(Q) DR=AND2(D,RN) Q=DFF(DR,CLK) ;
"""

REF_SOURCES = [
    "bdf_ref_cut.v", "bdf_ref_cut_map.vh", "bdf_cut_scan_chains.v", "bdf_cut_chirp_seq.v",
    "bdf_cut_decim.v", "bdf_cut_rx_chain.v", "bdf_cut_cpu.v", "bdf_cut_alu.v",
    "ref_cut_netlist.ys", "cut_netlist_map.ys", "kyupy_cells_map.v",
]
SWEEP_SOURCES = ["bdf_sweep_cut.v", "bdf_cut_scan_chains.v", "cut_netlist_map.ys",
                 "kyupy_cells_map.v"]

CELL_NAME = re.compile(r"g_chain\[(\d+)\]\.chain_q\[(\d+)\]")


def _log(message):
    print(f"[cut_sim] {message}", flush=True)


def _fingerprint(names, extra=""):
    import hashlib
    digest = hashlib.sha256(extra.encode())
    for name in names:
        digest.update((CUT_DIR / name).read_bytes())
    return digest.hexdigest()[:16]


def _run_yosys(commands, netlist, log_file):
    if shutil.which("yosys") is None:
        raise RuntimeError("yosys is not on PATH")
    env = dict(os.environ, TMPDIR="/tmp")
    script = f"{commands}; write_verilog -noattr {netlist}"
    result = subprocess.run(["yosys", "-q", "-l", str(log_file), "-p", script], cwd=REPO_ROOT,
                            env=env, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"yosys failed, see {log_file}\n{result.stderr[-2000:]}")


def synthesize(name, commands, sources):
    """Run Yosys once per source fingerprint and return the netlist path."""
    directory = build_dir() / "cut"
    directory.mkdir(parents=True, exist_ok=True)
    netlist = directory / f"{name}_netlist.v"
    stamp = directory / f"{name}_netlist.stamp"
    fingerprint = _fingerprint(sources, commands)
    with exclusive(directory / f"{name}_netlist.lock", f"[cut_sim] {name} netlist"):
        if netlist.exists() and stamp.exists() and stamp.read_text() == fingerprint:
            return netlist
        _log(f"synthesizing {name} with yosys")
        started = time.time()
        _run_yosys(commands, netlist, directory / f"{name}_netlist.log")
        stamp.write_text(fingerprint)
        _log(f"{name} netlist written in {time.time() - started:.1f} s")
    return netlist


def ref_cut_netlist():
    return synthesize("ref_cut", "script dv/cut/ref_cut_netlist.ys", REF_SOURCES)


def sweep_cut_netlist(**params):
    tag = "_".join(f"{key.lower()}{value}" for key, value in sorted(params.items()))
    settings = " ".join(f"-set {key} {value}" for key, value in sorted(params.items()))
    commands = (
        "read_verilog dv/cut/bdf_sweep_cut.v dv/cut/bdf_cut_scan_chains.v; "
        f"chparam {settings} bdf_sweep_cut; "
        "hierarchy -check -top bdf_sweep_cut; script dv/cut/cut_netlist_map.ys")
    return synthesize(f"sweep_{tag}", commands, SWEEP_SOURCES)


def load_circuit(netlist):
    """Parse a netlist with kyupy, caching the circuit next to it."""
    import pickle

    netlist = Path(netlist)
    cache = netlist.with_suffix(".pickle")
    with exclusive(netlist.with_suffix(".pickle.lock"), f"[cut_sim] {netlist.name} parse"):
        if cache.exists() and cache.stat().st_mtime >= netlist.stat().st_mtime:
            with open(cache, "rb") as handle:
                return pickle.load(handle)
        return _parse_circuit(netlist, cache)


def _parse_circuit(netlist, cache):
    import pickle
    from kyupy import techlib, verilog

    _log(f"parsing {netlist.name} with kyupy")
    started = time.time()
    library = techlib.TechLib(KYUPY_CELLS)

    # Drop the single-bit wire declarations, which carry nothing kyupy uses
    # and take about half of its parse time
    text = re.sub(r"^\s*wire [^\[\n]*;\n", "", netlist.read_text(), flags=re.M)
    circuit = verilog.parse(text, tlib=library)

    # Expand the reset flops into a DFF behind an AND on D
    for node in [n for n in circuit.nodes if n.kind == "DFFR"]:
        circuit.substitute(node, library.cells["DFFR"][0])
    with open(cache, "wb") as handle:
        pickle.dump(circuit, handle)
    _log(f"parsed {len(circuit.cells)} cells in {time.time() - started:.1f} s")
    return circuit


class CutSim:
    """Pattern-parallel 3-valued capture simulation of a CUT netlist.

    Cells are numbered chain-major, head first, which is also the column
    order of every load state and response.
    """

    def __init__(self, netlist, chain_lengths, chain_domains, batch=8192, jit=False):
        from kyupy import logic_sim

        self.chain_lengths = np.asarray(chain_lengths, dtype=np.int64)
        self.chain_domains = np.asarray(chain_domains, dtype=np.int64)
        self.num_chains = len(self.chain_lengths)
        self.num_cells = int(self.chain_lengths.sum())
        self.offsets = chain_offsets(self.chain_lengths)
        self.cell_chain = np.repeat(np.arange(self.num_chains), self.chain_lengths)
        self.cell_domain = self.chain_domains[self.cell_chain]
        self.batch = batch
        self.circuit = load_circuit(netlist)

        # Scan cells from the flop names
        s_nodes = self.circuit.s_nodes
        num_io = len(self.circuit.io_nodes)
        flops = s_nodes[num_io:]
        if len(flops) != self.num_cells:
            raise ValueError(f"netlist has {len(flops)} flops, chain table has {self.num_cells}")
        self.flop_cell = np.full(len(flops), -1, dtype=np.int64)
        for index, node in enumerate(flops):
            match = CELL_NAME.search(node.name)
            if match is None:
                raise ValueError(f"flop {node.name} is not a scan cell")
            chain, position = int(match[1]), int(match[2])
            if chain >= self.num_chains or position >= self.chain_lengths[chain]:
                raise ValueError(f"flop {node.name} is outside the chain table")
            self.flop_cell[index] = self.offsets[chain] + position
        if len(np.unique(self.flop_cell)) != self.num_cells:
            raise ValueError("scan cells are named more than once")
        self.cell_flop = np.argsort(self.flop_cell)

        # Ports by name
        self.ports = {node.name: index for index, node in enumerate(self.circuit.io_nodes)}
        self.sim = logic_sim.LogicSim4V(self.circuit, sims=batch, c_reuse=True, strip_forks=True)

        # Numba takes about 35 s to compile kyupy's 4-valued kernel, which
        # is more than a short run needs, so the plain Python kernel is the
        # default. Pass jit=True for long runs.
        self.kernel = logic_sim.c_prop_4v_cpu
        if not jit:
            self.kernel = getattr(self.kernel, "py_func", self.kernel)
        self.pi_names = [self.circuit.io_nodes[i].name for i in self.sim.pi_s_locs]
        self.so_s_locs = np.array([self.ports[f"so[{c}]"] for c in range(self.num_chains)])
        self.nbytes = self.sim.c.shape[-1]

    # Bit-plane helpers. kyupy keeps 4-valued logic as two planes per line,
    # 0 as (0, 0), 1 as (1, 1) and X as (1, 0).

    def _pack(self, value, known):
        planes = np.empty((value.shape[0], 2, self.nbytes), dtype=np.uint8)
        planes[:, 0] = np.packbits(value | ~known, axis=-1, bitorder="little")[:, :self.nbytes]
        planes[:, 1] = np.packbits(value & known, axis=-1, bitorder="little")[:, :self.nbytes]
        return planes

    def _unpack(self, planes, patterns):
        plane0 = np.unpackbits(planes[:, 0], axis=-1, bitorder="little")[:, :patterns]
        plane1 = np.unpackbits(planes[:, 1], axis=-1, bitorder="little")[:, :patterns]
        known = plane0 == plane1
        return plane1.astype(bool), known

    def _input_planes(self, inputs):
        """Bit planes for the primary inputs.

        inputs maps a port bit name to 0, 1, X or a bool array with one
        value per pattern. Ports that are not named are X.
        """
        planes = np.zeros((len(self.pi_names), 2, self.nbytes), dtype=np.uint8)
        for row, name in enumerate(self.pi_names):
            value = inputs.get(name, X)
            if isinstance(value, np.ndarray):
                bits = np.zeros(self.batch, dtype=bool)
                bits[:len(value)] = value
                planes[row] = self._pack(bits[np.newaxis], np.ones((1, self.batch), bool))[0]
            elif value == ONE:
                planes[row] = 0xFF
            elif value == X:
                planes[row, 0] = 0xFF
        return planes

    def has_isolation(self):
        return any(name.partition("[")[0] == "iso" for name in self.pi_names)

    def _port_inputs(self, se, tp_ctrl_en, tp_obs_en, x_src, domain=None):
        """Capture values of the ports. In a run of one domain only that domain is in test
        and isolated, and every functional reset is released."""
        if domain is not None and not self.has_isolation():
            raise ValueError("the netlist has no iso port, so it cannot run one domain alone")
        inputs = {"test_mode": ONE, "func_rst_n": X}
        for name in self.pi_names:
            base, _, rest = name.partition("[")
            bit = int(rest[:-1]) if rest else 0
            if base == "domain_test":
                inputs[name] = ONE if domain is None or bit == domain else ZERO
            elif base == "iso":
                inputs[name] = ONE if domain is not None and bit == domain else ZERO
            elif base == "func_rst_n":
                inputs[name] = X if domain is None else ONE
            elif base == "se":
                inputs[name] = se if domain is None or bit == domain else ZERO
            elif base == "tp_ctrl_en":
                inputs[name] = (int(tp_ctrl_en) >> bit) & 1
            elif base == "tp_obs_en":
                inputs[name] = (int(tp_obs_en) >> bit) & 1
            elif base == "x_src":
                inputs[name] = X if x_src is None else (int(x_src) >> bit) & 1
        return inputs

    def _propagate(self, state, pi_planes):
        """Next-state planes of every flop for flop-ordered state planes."""
        sim = self.sim
        sim.c[sim.pi_c_locs] = pi_planes
        sim.c[sim.ppi_c_locs] = state
        self.kernel(sim.ops, sim.c_locs, sim.c, -1, sim._full_mask, 2, sim.tmp_idx, sim.tmp2_idx)
        return sim.c[sim.ppo_c_locs].copy()

    def capture(self, load_state, pulse_schedule, tp_ctrl_en=0, tp_obs_en=0, x_src=None,
                domain=None):
        """Capture responses for load_state [patterns, cells] of 0, 1 and X.

        pulse_schedule is a list of slots, each a set of domains pulsed
        together from the state before the slot. Scan enable is low, test
        mode high, the functional reset X and x_src X unless a value is
        given. With domain set, only that domain is in test mode and
        isolated, and every functional reset is high. Returns [patterns,
        cells] with 0, 1 and 2 for X.
        """
        value, known = to_planes(load_state)
        patterns = value.shape[0]
        if value.shape[1] != self.num_cells:
            raise ValueError(f"expected {self.num_cells} cells, got {value.shape[1]}")
        pi_planes = self._input_planes(
            self._port_inputs(ZERO, tp_ctrl_en, tp_obs_en, x_src, domain))
        slots = [np.isin(self.cell_domain[self.flop_cell], _slot_domains(s))
                 for s in pulse_schedule]
        result = np.empty((patterns, self.num_cells), dtype=np.uint8)
        for start in range(0, patterns, self.batch):
            stop = min(patterns, start + self.batch)
            count = stop - start
            flop_value = np.zeros((self.num_cells, self.batch), dtype=bool)
            flop_known = np.ones((self.num_cells, self.batch), dtype=bool)
            flop_value[:, :count] = value[start:stop, self.flop_cell].T
            flop_known[:, :count] = known[start:stop, self.flop_cell].T
            state = self._pack(flop_value, flop_known)
            for update in slots:
                captured = self._propagate(state, pi_planes)
                state[update] = captured[update]
            out_value, out_known = self._unpack(state, count)
            result[start:stop] = from_planes(out_value, out_known).T[:, self.cell_flop]
        return result

    def fault_sim(self):
        if getattr(self, "_fault_sim", None) is None:
            self._fault_sim = FaultSim(self)
        return self._fault_sim

    def coverage(self, load_states, pulse_schedule, masks=None, **options):
        """Stuck-at and transition coverage, see FaultSim.run for options."""
        report = self.fault_sim().run(load_states, pulse_schedule, masks, **options)
        return report["stuck_at"], report["transition"]

    def shift_check(self, rng=None):
        """Check the stitching against the flop names with one shift cycle.

        With scan enable high every cell must capture its left neighbour
        (si for the head) and so must show the tail. Returns the number of
        cells that do not.
        """
        rng = np.random.default_rng(1) if rng is None else rng
        sims = min(self.batch, 64)
        load = rng.integers(0, 2, size=(sims, self.num_cells)).astype(bool)
        si = rng.integers(0, 2, size=(sims, self.num_chains)).astype(bool)
        flop_value = np.zeros((self.num_cells, self.batch), dtype=bool)
        flop_value[:, :sims] = load[:, self.flop_cell].T
        state = self._pack(flop_value, np.ones_like(flop_value))
        inputs = self._port_inputs(ONE, 0, 0, None)
        for chain in range(self.num_chains):
            inputs[f"si[{chain}]"] = si[:, chain]
        pi_planes = self._input_planes(inputs)
        captured = self._propagate(state, pi_planes)
        got_value, got_known = self._unpack(captured, sims)
        got = from_planes(got_value, got_known).T[:, self.cell_flop]

        expected = np.empty((sims, self.num_cells), dtype=np.uint8)
        for chain in range(self.num_chains):
            first = self.offsets[chain]
            length = self.chain_lengths[chain]
            expected[:, first] = si[:, chain]
            expected[:, first + 1:first + length] = load[:, first:first + length - 1]
        errors = int((got != expected).any(axis=0).sum())

        # The so ports show the tails before the shift
        so_planes = self.sim.c[self.sim.c_locs[self.sim.ppo_offset + self.so_s_locs]]
        so_value, so_known = self._unpack(so_planes, sims)
        tails = self.offsets + self.chain_lengths - 1
        errors += int((~so_known.T | (so_value.T != load[:, tails])).any(axis=0).sum())
        return errors


# Reference CUT

REF_MAP = CUT_DIR / "ref_cut.json"


def ref_cut_map():
    import json
    with open(REF_MAP) as handle:
        return json.load(handle)


def ref_x_cells(ref_map=None):
    """Global indices of the X-capturing cells listed in ref_cut.json."""
    ref_map = ref_cut_map() if ref_map is None else ref_map
    offsets = chain_offsets(ref_map["chain_lengths"])
    return sorted(int(offsets[chain]) + position
                  for chain, positions in enumerate(ref_map["x_cells"]) for position in positions)


class RefCutSim(CutSim):
    """Capture simulation of the reference CUT netlist."""

    def __init__(self, batch=8192, jit=False):
        self.map = ref_cut_map()
        super().__init__(ref_cut_netlist(), self.map["chain_lengths"], self.map["chain_domains"],
                         batch, jit)

    def find_x_cells(self, pulse_schedule=((0, 1, 2),), patterns=256, seed=3):
        """Cells that capture X in every and in any of random loads."""
        rng = np.random.default_rng(seed)
        loads = rng.integers(0, 2, size=(patterns, self.num_cells), dtype=np.uint8)
        unknown = self.capture(loads, pulse_schedule) == X
        return np.flatnonzero(unknown.all(axis=0)), np.flatnonzero(unknown.any(axis=0))


# Fault simulation
#
# kyupy's own kernels evaluate every gate for every fault, which takes about
# 0.2 s per frame on the reference CUT. The simulator below reuses kyupy's
# levelized operation schedule, evaluates the good machine once per frame
# and then only the fanout cone in which a fault changes a value.

FAULT_KINDS = ("sa0", "sa1", "str", "stf")


def _not(a):
    out = np.empty_like(a)
    out[:, 0] = ~a[:, 1]
    out[:, 1] = ~a[:, 0]
    return out


def _and(*ins):
    out = ins[0].copy()
    for a in ins[1:]:
        out &= a
    return out


def _or(*ins):
    out = ins[0].copy()
    for a in ins[1:]:
        out |= a
    return out


def _xor(*ins):
    out = ins[0].copy()
    for a in ins[1:]:
        may = (out[:, 0] & ~a[:, 1]) | (~out[:, 1] & a[:, 0])
        sure = (out[:, 1] & ~a[:, 0]) | (~out[:, 0] & a[:, 1])
        out[:, 0] = may
        out[:, 1] = sure
    return out


def _gate_table():
    from kyupy import sim as ksim
    table = {}
    for width in (2, 3, 4):
        table[int(getattr(ksim, f"AND{width}"))] = (width, _and)
        table[int(getattr(ksim, f"NAND{width}"))] = (width, lambda *i: _not(_and(*i)))
        table[int(getattr(ksim, f"OR{width}"))] = (width, _or)
        table[int(getattr(ksim, f"NOR{width}"))] = (width, lambda *i: _not(_or(*i)))
        table[int(getattr(ksim, f"XOR{width}"))] = (width, _xor)
        table[int(getattr(ksim, f"XNOR{width}"))] = (width, lambda *i: _not(_xor(*i)))
    table[int(ksim.BUF1)] = (1, lambda a: a.copy())
    table[int(ksim.INV1)] = (1, _not)
    table[int(ksim.AO21)] = (3, lambda a, b, c: _or(_and(a, b), c))
    table[int(ksim.AOI21)] = (3, lambda a, b, c: _not(_or(_and(a, b), c)))
    table[int(ksim.OA21)] = (3, lambda a, b, c: _and(_or(a, b), c))
    table[int(ksim.OAI21)] = (3, lambda a, b, c: _not(_and(_or(a, b), c)))
    table[int(ksim.AO22)] = (4, lambda a, b, c, d: _or(_and(a, b), _and(c, d)))
    table[int(ksim.AOI22)] = (4, lambda a, b, c, d: _not(_or(_and(a, b), _and(c, d))))
    table[int(ksim.OA22)] = (4, lambda a, b, c, d: _and(_or(a, b), _or(c, d)))
    table[int(ksim.OAI22)] = (4, lambda a, b, c, d: _not(_and(_or(a, b), _or(c, d))))
    table[int(ksim.AO211)] = (4, lambda a, b, c, d: _or(_and(a, b), c, d))
    table[int(ksim.AOI211)] = (4, lambda a, b, c, d: _not(_or(_and(a, b), c, d)))
    table[int(ksim.OA211)] = (4, lambda a, b, c, d: _and(_or(a, b), c, d))
    table[int(ksim.OAI211)] = (4, lambda a, b, c, d: _not(_and(_or(a, b), c, d)))
    table[int(ksim.MUX21)] = (3, lambda a, b, s: _or(_and(a, _not(s)), _and(b, s)))
    return table


class FaultSim:
    """Cone-limited 3-valued stuck-at and transition fault simulation.

    Values are kyupy bit planes indexed by kyupy line number. A fault sits
    on the output line of one scheduled operation, so fanout branches are
    separate fault sites. Transition faults are launch-on-capture: the
    first slot after a load launches, and each later slot captures what
    the previous slot launched one functional period before.
    """

    def __init__(self, cut):
        from kyupy import sim as ksim

        self.cut = cut
        circuit = cut.circuit
        schedule = ksim.SimOps(circuit, strip_forks=False)
        self.ops = schedule.ops[:, :6].astype(np.int64)
        self.kinds = schedule.ops[:, 0].astype(np.int64)
        self.num_locs = schedule.c_locs_len
        self.zero = schedule.zero_idx
        self.level_bounds = list(zip(schedule.level_starts, schedule.level_stops))
        self.gates = _gate_table()
        unknown = set(np.unique(self.kinds).tolist()) - set(self.gates)
        if unknown:
            raise ValueError(f"no gate model for kyupy operations {unknown}")

        num_ops = len(self.ops)
        self.op_level = np.zeros(num_ops, dtype=np.int64)
        for level, (start, stop) in enumerate(self.level_bounds):
            self.op_level[start:stop] = level
        self.op_of_line = np.full(self.num_locs, -1, dtype=np.int64)
        self.op_of_line[self.ops[:, 1]] = np.arange(num_ops)

        # Readers of every location, as a compressed table
        pins = self.ops[:, 2:6]
        reader_loc = pins.ravel()
        reader_op = np.repeat(np.arange(num_ops), 4)
        keep = reader_loc != self.zero
        order = np.argsort(reader_loc[keep], kind="stable")
        self.reader_ops = reader_op[keep][order]
        self.reader_start = np.searchsorted(reader_loc[keep][order], np.arange(self.num_locs + 1))
        drivers = self.op_of_line[pins]
        assert np.all((drivers < 0) | (self.op_level[np.maximum(drivers, 0)] < self.op_level[:, None]))

        # Scan cell and port locations
        num_io = len(circuit.io_nodes)
        s_nodes = circuit.s_nodes
        flops = s_nodes[num_io:]
        self.flop_q = schedule.ppi_offset + num_io + np.arange(len(flops))
        self.flop_d = np.array([node.ins[0].index for node in flops])
        self.pi_locs = schedule.ppi_offset + cut.sim.pi_s_locs
        self.pi_names = cut.pi_names

        # Fault sites: every operation output except the constant sources
        self.sites = np.unique(self.ops[:, 1])

    # Evaluation

    def _eval(self, values, op_index):
        """Evaluate operations of one level into new output planes."""
        out = np.empty((len(op_index), 2, values.shape[-1]), dtype=np.uint8)
        kinds = self.kinds[op_index]
        for kind in np.unique(kinds):
            pick = np.flatnonzero(kinds == kind)
            width, function = self.gates[int(kind)]
            ops = self.ops[op_index[pick]]
            out[pick] = function(*[values[ops[:, 2 + pin]] for pin in range(width)])
        return out

    def good_frame(self, state, pi_planes):
        """Values of every location for flop-ordered state planes."""
        values = np.zeros((self.num_locs, 2, state.shape[-1]), dtype=np.uint8)
        values[self.pi_locs] = pi_planes
        values[self.flop_q] = state
        for start, stop in self.level_bounds:
            index = np.arange(start, stop)
            values[self.ops[index, 1]] = self._eval(values, index)
        return values

    def faulty_frame(self, good, work, site, model, mask, state_diff, diff_planes):
        """Propagate one fault through one frame, cone only.

        work must equal good on entry and does again on return. model is
        0 or 1 for forcing that value where mask is set, or None for no
        injection. Returns the faulty D planes of every flop and the settled
        value of the fault site before injection.
        """
        pending = np.zeros(len(self.ops), dtype=bool)
        touched = []
        site_op = self.op_of_line[site]
        pending[site_op] = True
        first = self.op_level[site_op]
        if len(state_diff):
            lines = self.flop_q[state_diff]
            work[lines] = diff_planes
            touched.append(lines)
            readers = self._readers(lines)
            pending[readers] = True
            if len(readers):
                first = min(first, int(self.op_level[readers].min()))
        settled = None
        for start, stop in self.level_bounds[first:]:
            index = np.flatnonzero(pending[start:stop])
            if len(index) == 0:
                continue
            index += start
            new = self._eval(work, index)
            outputs = self.ops[index, 1]
            hit = np.flatnonzero(outputs == site)
            if len(hit):
                settled = new[hit[0]].copy()
                if model == 0:
                    new[hit[0]] &= ~mask
                elif model == 1:
                    new[hit[0]] |= mask
            changed = np.any(new != good[outputs], axis=(1, 2))
            if changed.any():
                lines = outputs[changed]
                work[lines] = new[changed]
                touched.append(lines)
                pending[self._readers(lines)] = True
        d_planes = work[self.flop_d].copy()
        for lines in touched:
            work[lines] = good[lines]
        return d_planes, settled

    def _readers(self, lines):
        starts = self.reader_start[lines]
        counts = self.reader_start[lines + 1] - starts
        total = int(counts.sum())
        if total == 0:
            return np.zeros(0, dtype=np.int64)
        offsets = np.repeat(starts - np.cumsum(counts) + counts, counts) + np.arange(total)
        return self.reader_ops[offsets]

    # Fault list and driver

    def _input_planes(self, inputs, nbytes):
        planes = np.zeros((len(self.pi_names), 2, nbytes), dtype=np.uint8)
        for row, name in enumerate(self.pi_names):
            value = inputs.get(name, X)
            if isinstance(value, np.ndarray):
                planes[row] = _pack_planes(value[np.newaxis], np.ones((1, len(value)), bool),
                                           nbytes)[0]
            elif value == ONE:
                planes[row] = 0xFF
            elif value == X:
                planes[row, 0] = 0xFF
        return planes

    def run(self, load_states, pulse_schedule, masks=None, tp_ctrl_en=0, tp_obs_en=0,
            sample=None, seed=1, screen=256, batch=1024, log=None, faults=None,
            engine="kernel", domain=None):
        """Fault-simulate load_states under pulse_schedule.

        masks is None to observe every known cell, or a [patterns, cells]
        bool array of observed cells. sample picks that many fault sites at
        random (four faults each). faults, when given, is a (sites, kinds)
        pair of arrays that replaces the fault list. A stuck-at fault that no
        capture reveals is still counted when one shift cycle shows it,
        because the chain test and every unload exercise the scan path.
        engine is "kernel" for the compiled kernel or "python" for the numpy
        cone loop, which give the same result. domain names the domain of a run
        of one domain: the ports are set as for CutSim.capture with that domain,
        and the shift cycle moves and shows only its cells, so pass masks that
        observe only its cells too. Returns a report dict.
        """
        if engine not in ("kernel", "python"):
            raise ValueError(f"unknown fault simulation engine {engine}")
        cut = self.cut
        started = time.time()
        value, known = to_planes(load_states)
        patterns = value.shape[0]
        observe = known.copy() if masks is None else (np.asarray(masks, dtype=bool) & known)
        rng = np.random.default_rng(seed)
        if faults is not None:
            fault_site = np.asarray(faults[0], dtype=np.int64)
            fault_kind = np.asarray(faults[1], dtype=np.int64)
            sites = np.unique(fault_site)
        else:
            sites = self.sites
            if sample is not None and sample < len(sites):
                sites = np.sort(rng.choice(sites, size=sample, replace=False))
            fault_site = np.repeat(sites, len(FAULT_KINDS))
            fault_kind = np.tile(np.arange(len(FAULT_KINDS)), len(sites))
        detected = np.zeros(len(fault_site), dtype=bool)
        flop_domain = cut.cell_domain[cut.flop_cell]
        slots = [np.isin(flop_domain, _slot_domains(slot)) for slot in pulse_schedule]
        inputs = cut._port_inputs(ZERO, tp_ctrl_en, tp_obs_en, None, domain)

        bounds = [(0, min(screen, patterns))]
        bounds += [(b, min(patterns, b + batch)) for b in range(bounds[0][1], patterns, batch)]
        for start, stop in bounds:
            todo = np.flatnonzero(~detected)
            if len(todo) == 0:
                break
            count = stop - start
            nbytes = -(-count // 8)
            pi_planes = self._input_planes(inputs, nbytes)
            state = _pack_planes(value[start:stop, cut.flop_cell].T,
                                 known[start:stop, cut.flop_cell].T, nbytes)
            seen = np.packbits(observe[start:stop, cut.flop_cell].T, axis=-1, bitorder="little")

            # Good machine, frame by frame
            good_values, good_states = [], [state]
            for update in slots:
                frame = self.good_frame(good_states[-1], pi_planes)
                following = good_states[-1].copy()
                following[update] = frame[self.flop_d][update]
                good_values.append(frame)
                good_states.append(following)

            if engine == "kernel":
                self._run_kernel(fault_site, fault_kind, todo, good_values, good_states, slots,
                                 seen, detected)
            else:
                self._run_python(fault_site, fault_kind, todo, state, good_values, good_states,
                                 slots, seen, nbytes, detected)
            if log:
                log(f"patterns {start}..{stop - 1}: {detected.sum()} of {len(detected)} faults "
                    f"detected, {time.time() - started:.0f} s")

        # Stuck-at faults on the scan path show up in one shift cycle
        by_shift = np.zeros(len(fault_site), dtype=bool)
        count = min(screen, patterns)
        nbytes = -(-count // 8)
        shift_inputs = cut._port_inputs(ONE, tp_ctrl_en, tp_obs_en, None, domain)
        for chain in range(cut.num_chains):
            shift_inputs[f"si[{chain}]"] = rng.integers(0, 2, size=count).astype(bool)
        shift_pi = self._input_planes(shift_inputs, nbytes)
        state = _pack_planes(value[:count, cut.flop_cell].T, known[:count, cut.flop_cell].T,
                             nbytes)
        frame = self.good_frame(state, shift_pi)
        todo = np.flatnonzero(~detected & (fault_kind < 2))
        shifting = np.ones(len(self.flop_d), dtype=bool)
        if domain is not None:
            shifting = flop_domain == domain
        if engine == "kernel":
            following = state.copy()
            following[shifting] = frame[self.flop_d][shifting]
            seen = np.packbits(np.repeat(shifting[:, np.newaxis], count, axis=1), axis=-1,
                               bitorder="little")
            self._run_kernel(fault_site, fault_kind, todo, [frame], [state, following],
                             [shifting], seen, by_shift)
        else:
            work = frame.copy()
            good_d = frame[self.flop_d]
            empty = np.zeros(0, dtype=np.int64)
            for fault in todo:
                model = int(FAULT_KINDS[fault_kind[fault]] == "sa1")
                d_planes, _ = self.faulty_frame(frame, work, fault_site[fault], model,
                                                np.full(nbytes, 0xFF, np.uint8), empty, empty)
                both_known = ~(d_planes[:, 0] ^ d_planes[:, 1]) & ~(good_d[:, 0] ^ good_d[:, 1])
                differ = (d_planes[:, 1] ^ good_d[:, 1]) & both_known
                by_shift[fault] = bool(np.any(differ[shifting]))

        stuck = fault_kind < 2
        total_stuck = int(stuck.sum())
        total_transition = int((~stuck).sum())
        found_stuck = int((detected | by_shift)[stuck].sum())
        found_transition = int(detected[~stuck].sum())
        return {
            "patterns": patterns,
            "sites": len(sites),
            "all_sites": len(self.sites),
            "stuck_at": found_stuck / total_stuck if total_stuck else 0.0,
            "transition": found_transition / total_transition if total_transition else 0.0,
            "stuck_at_by_capture": int((detected & stuck).sum()),
            "stuck_at_by_shift": int((by_shift & ~detected & stuck).sum()),
            "stuck_at_faults": total_stuck,
            "transition_faults": total_transition,
            "seconds": time.time() - started,
            "fault_site": fault_site,
            "fault_kind": fault_kind,
            "detected": detected | by_shift,
        }

    def _kernel_tables(self):
        if getattr(self, "_tables", None) is None:
            from . import fault_kernel
            codes, widths = fault_kernel.op_table(self.kinds)
            line_flop = np.full(self.num_locs, -1, dtype=np.int64)
            line_flop[self.flop_d] = np.arange(len(self.flop_d))
            self._tables = dict(codes=codes, widths=widths, outs=self.ops[:, 1].copy(),
                                ins=np.ascontiguousarray(self.ops[:, 2:6]), line_flop=line_flop)
        return self._tables

    def _run_kernel(self, fault_site, fault_kind, todo, good_values, good_states, slots, seen,
                    detected):
        """Mark detected faults of todo with the compiled kernel."""
        from . import fault_kernel
        tables = self._kernel_tables()
        good = np.stack([fault_kernel.to_words(frame) for frame in good_values])
        states = np.stack([fault_kernel.to_words(state) for state in good_states])
        seen_words = fault_kernel.to_words(
            np.stack([seen, seen], axis=1))[:, 0].copy()
        update = np.array(slots, dtype=bool).reshape(len(slots), -1)
        found = np.zeros(len(fault_site), dtype=np.bool_)
        fault_kernel.run_faults(
            fault_site, fault_kind, np.asarray(todo, dtype=np.int64), tables["codes"],
            tables["widths"], tables["outs"], tables["ins"], self.op_of_line, self.reader_start,
            self.reader_ops, good, states, good.copy(), self.flop_q, tables["line_flop"], update,
            seen_words, found)
        detected |= found

    def _run_python(self, fault_site, fault_kind, todo, state, good_values, good_states, slots,
                    seen, nbytes, detected):
        """Mark detected faults of todo with the numpy cone loop."""
        works = [frame.copy() for frame in good_values]
        final = good_states[-1]
        for fault in todo:
            site, kind = fault_site[fault], FAULT_KINDS[fault_kind[fault]]
            faulty = state.copy()
            state_diff = np.zeros(0, dtype=np.int64)
            settled = None
            for index, update in enumerate(slots):
                model, mask = None, None
                if kind in ("sa0", "sa1"):
                    model, mask = int(kind == "sa1"), np.full(nbytes, 0xFF, np.uint8)
                elif index > 0 and kind == "str":
                    model, mask = 0, ~settled[0]
                elif index > 0:
                    model, mask = 1, settled[1].copy()
                d_planes, settled = self.faulty_frame(
                    good_values[index], works[index], site, model, mask, state_diff,
                    faulty[state_diff])
                faulty[update] = d_planes[update]
                state_diff = np.flatnonzero(
                    np.any(faulty != good_states[index + 1], axis=(1, 2)))
            if len(state_diff):
                both_known = ~(faulty[state_diff, 0] ^ faulty[state_diff, 1]) & \
                    ~(final[state_diff, 0] ^ final[state_diff, 1])
                differ = (faulty[state_diff, 1] ^ final[state_diff, 1]) & both_known
                detected[fault] = bool(np.any(differ & seen[state_diff]))


def _pack_planes(value, known, nbytes):
    """Pack [rows, patterns] value and known bits into kyupy planes."""
    planes = np.zeros((value.shape[0], 2, nbytes), dtype=np.uint8)
    may = np.packbits(value | ~known, axis=-1, bitorder="little")[:, :nbytes]
    sure = np.packbits(value & known, axis=-1, bitorder="little")[:, :nbytes]
    planes[:, 0, :may.shape[1]] = may
    planes[:, 1, :sure.shape[1]] = sure
    return planes


# Command line

def _parse_schedule(text):
    """Parse slots written as '0,1,2/0,1,2' into [[0, 1, 2], [0, 1, 2]]."""
    return [[int(d) for d in slot.split(",") if d != ""] for slot in text.split("/")]


def main(argv=None):
    import argparse

    parser = argparse.ArgumentParser(description="Reference CUT capture statistics and coverage")
    parser.add_argument("command", choices=["stats", "coverage"])
    parser.add_argument("--patterns", type=int, default=1024)
    parser.add_argument("--schedule", default="0,1,2", help="slots such as 0,1,2/0,1,2")
    parser.add_argument("--tp-ctrl", type=lambda v: int(v, 0), default=0)
    parser.add_argument("--tp-obs", type=lambda v: int(v, 0), default=0)
    parser.add_argument("--sample", type=int, default=1000, help="fault sites, 0 for all")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    schedule = _parse_schedule(args.schedule)
    sim = RefCutSim()
    rng = np.random.default_rng(args.seed)
    loads = rng.integers(0, 2, size=(args.patterns, sim.num_cells), dtype=np.uint8)
    _log(f"{args.patterns} random loads, slots {schedule}, tp_ctrl_en {args.tp_ctrl:#06x}, "
         f"tp_obs_en {args.tp_obs:#06x}")

    if args.command == "stats":
        started = time.time()
        responses = sim.capture(loads, schedule, args.tp_ctrl, args.tp_obs)
        known = responses != X
        _log(f"capture took {time.time() - started:.1f} s")
        _log(f"X cells {(~known).all(axis=0).mean():.3%}, "
             f"changed {((responses != loads) & known).sum() / known.sum():.2%}, "
             f"ones {(responses == ONE).sum() / known.sum():.2%}")
        return 0

    masks = np.ones(loads.shape, dtype=bool)
    masks[:, ref_x_cells()] = False
    report = sim.fault_sim().run(loads, schedule, masks, args.tp_ctrl, args.tp_obs,
                                 sample=args.sample or None, seed=args.seed, log=_log)
    for name, total in (("stuck_at", report["stuck_at_faults"]),
                        ("transition", report["transition_faults"])):
        value = report[name]
        margin = 1.96 * np.sqrt(value * (1 - value) / total)
        _log(f"{name} coverage {value:.2%} +- {margin:.2%} over {total} sampled faults")
    _log(f"stuck-at faults found only by shifting: {report['stuck_at_by_shift']}")
    _log(f"{report['sites']} of {report['all_sites']} fault sites in {report['seconds']:.0f} s")
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
