# Top-level build configurations

import json
import re
from dataclasses import dataclass, field, replace
from typing import Tuple

from dv.common.runner import REPO_ROOT, read_filelist

TOPLEVEL = "bdf_tb_top"
TB_SOURCES = [
    REPO_ROOT / "dv" / "cut" / "bdf_cut_scan_chains.v",
    REPO_ROOT / "dv" / "cut" / "bdf_tb_sram.v",
    REPO_ROOT / "dv" / "cut" / "bdf_sweep_cut.v",
    REPO_ROOT / "dv" / "top" / "bdf_tb_top.v",
]

REF_CUT_SOURCES = [
    REPO_ROOT / "dv" / "cut" / name
    for name in ("bdf_cut_alu.v", "bdf_cut_rx_chain.v", "bdf_cut_decim.v", "bdf_cut_chirp_seq.v",
                 "bdf_cut_cpu.v", "bdf_ref_cut.v")
]

COLLAR_FILELIST = REPO_ROOT / "rtl" / "bdf_mbist_collar.f"

# X source modes of the testbench
X_RANDOM, X_HELD, X_UNKNOWN = 0, 1, 2

MEMORY_FIELDS = (
    # (block or testbench parameter, Memory attribute, bits per memory)
    ("MEM_ADDR_WIDTH", "addr_width", 5),
    ("MEM_DOMAIN", "domain", 3),
    ("MEM_DATA_WIDTH", "data_width", 8),
    ("MEM_COL_MUX", "col_mux", 4),
    ("MEM_READ_LATENCY", "read_latency", 2),
    ("MEM_SPARE_ROWS", "spare_rows", 3),
    ("MEM_SPARE_COLS", "spare_cols", 2),
)
MAX_MEMS = 16


@dataclass(frozen=True)
class Memory:
    """One testbench SRAM and its collar."""

    addr_width: int
    domain: int
    data_width: int
    col_mux: int = 1
    read_latency: int = 1
    spare_rows: int = 1
    spare_cols: int = 1

    @property
    def depth(self):
        return 1 << self.addr_width

    @property
    def row_width(self):
        return self.addr_width - (self.col_mux.bit_length() - 1)

    @property
    def rows(self):
        return 1 << self.row_width


def pack_field(memories, attribute, width):
    value = 0
    for index, memory in enumerate(memories):
        value |= getattr(memory, attribute) << (width * index)
    return value


def verilog_literal(value, width):
    return f"{width}'h{value:x}"

PARAMETER_NAMES = (
    "NUM_CHAINS", "MAX_CHAIN_LEN", "NUM_CHANNELS", "NUM_DOMAINS", "PRPG_WIDTH", "MISR_WIDTH",
    "NUM_SESSIONS", "NUM_SEEDS", "GOLDEN_DEPTH", "NUM_TP_CTRL", "NUM_TP_OBS",
)

# Parameters that a file list may leave to the block's default
OPTIONAL_NAMES = ("SSN_WIDTH",)

# Domain tables of the run of one domain: entry bits, full width, the size that counts the
# used entries, and the sizes that a file list's table is only valid for
DOMAIN_TABLES = {
    "CHAIN_DOMAIN": (3, 1536, "NUM_CHAINS", ("NUM_DOMAINS",)),
    "TP_CTRL_DOMAIN": (3, 768, "NUM_TP_CTRL", ("NUM_DOMAINS",)),
    "TP_OBS_DOMAIN": (3, 768, "NUM_TP_OBS", ("NUM_DOMAINS",)),
    "DOMAIN_CHAIN_LEN": (13, 104, "NUM_DOMAINS", ("NUM_DOMAINS", "MAX_CHAIN_LEN")),
}


def unpack_literal(text, width, count):
    """Entries of a sized hex literal from a file list, with its quote escaped or not."""
    match = re.fullmatch(r"(\d+)\\?'h([0-9a-fA-F_]+)", text)
    if not match:
        raise ValueError(f"table literal {text} is not understood")
    value = int(match[2].replace("_", ""), 16)
    return [(value >> (width * index)) & ((1 << width) - 1) for index in range(count)]


def sweep_tables(values):
    """Tables of the sweep CUT: entry i in domain i mod NUM_DOMAINS, every L_d full length."""
    domains = values["NUM_DOMAINS"]
    tables = {name: [index % domains for index in range(values[size])]
              for name, (_, _, size, _) in DOMAIN_TABLES.items() if name != "DOMAIN_CHAIN_LEN"}
    tables["DOMAIN_CHAIN_LEN"] = [values["MAX_CHAIN_LEN"]] * domains
    return tables


def ref_cut_tables():
    """Tables of the reference CUT, from its map and its test point wiring."""
    ref_map = json.loads((REPO_ROOT / "dv" / "cut" / "ref_cut.json").read_text())
    chain_domains = ref_map["chain_domains"]
    lengths = ref_map["chain_lengths"]
    domain_lengths = []
    for domain in range(ref_map["num_domains"]):
        owned = [length for length, owner in zip(lengths, chain_domains) if owner == domain]

        # A domain without cells takes the shortest legal load
        domain_lengths.append(max(owned, default=2))
    return {
        "CHAIN_DOMAIN": list(chain_domains),
        "TP_CTRL_DOMAIN": REF_TP_CTRL_DOMAIN,
        "TP_OBS_DOMAIN": REF_TP_OBS_DOMAIN,
        "DOMAIN_CHAIN_LEN": domain_lengths,
    }


# Test point enables of the reference CUT by domain, as bdf_ref_cut.v wires them
REF_TP_CTRL_DOMAIN = [0] * 4 + [1] * 4 + [2] * 8
REF_TP_OBS_DOMAIN = [0] * 3 + [1] * 4 + [2] * 9


@dataclass(frozen=True)
class Build:
    name: str
    filelist: str
    overrides: dict = field(default_factory=dict)
    cpu_in_cut: int = 0
    cut_unequal: int = 0
    cut_x_cell: int = 0
    build_args: tuple = ()
    single_run: bool = False
    cut_fault_cell: int = -1
    cut_fault_value: int = 0
    ref_cut: bool = False
    x_mode: int = X_RANDOM
    x_seed: int = 0x1BDF5EED
    simulator: str = "verilator"
    memories: Tuple[Memory, ...] = ()
    mbist_pipe: int = 1
    domain_tables: dict = field(default_factory=dict)

    def sources(self):
        """RTL sources, include folders and the parameters of the file list."""
        sources, includes, parameters = read_filelist(self.filelist)
        collar_sources, collar_includes, _ = read_filelist(COLLAR_FILELIST)
        sources += [source for source in collar_sources if source not in sources]
        includes += [folder for folder in collar_includes if folder not in includes]

        # Icarus has no concurrent assertions, so its runs go without the bound checkers
        if self.simulator == "verilator":
            sources += read_filelist(REPO_ROOT / "rtl" / "bdf_lbist_sva.f")[0]
        if self.ref_cut:
            sources += REF_CUT_SOURCES
            includes = includes + [REPO_ROOT / "dv" / "cut"]
        return sources + TB_SOURCES, includes, parameters

    def defines(self):
        return {"BDF_REF_CUT": 1} if self.ref_cut else {}

    def params(self):
        """Block parameters as integers, as the model takes them."""
        parameters = self.sources()[2]
        values = {name: int(parameters[name]) for name in PARAMETER_NAMES + OPTIONAL_NAMES
                  if name in parameters}
        values.update(self.overrides)
        missing = [name for name in PARAMETER_NAMES if name not in values]
        if missing:
            raise ValueError(f"build {self.name} does not set {', '.join(missing)}")
        values["CPU_IN_CUT"] = self.cpu_in_cut
        values.update(self.memory_params())
        values.update(self.table_params(values, parameters))
        return values

    def table_params(self, values, parameters):
        """Domain tables as lists of the used entries.

        A build takes its own tables first, then those of its file list where it keeps the
        sizes they were written for, then the sweep CUT's rule.
        """
        tables = ref_cut_tables() if self.ref_cut else sweep_tables(values)
        for name, (width, _, size, depends) in DOMAIN_TABLES.items():
            if name in self.domain_tables:
                tables[name] = list(self.domain_tables[name])
            elif name in parameters and not self.ref_cut and not any(
                    depend in self.overrides for depend in depends):
                tables[name] = unpack_literal(parameters[name], width, values[size])
            if len(tables[name]) < values[size]:
                raise ValueError(f"build {self.name}: {name} has {len(tables[name])} entries, "
                                 f"{values[size]} needed")
            tables[name] = tables[name][:values[size]]
        return tables

    def memory_params(self):
        """Memory BIST parameters of the block, with MEM_ADDR_WIDTH and MEM_DOMAIN as lists."""
        if not 1 <= len(self.memories) <= MAX_MEMS:
            raise ValueError(f"build {self.name} has {len(self.memories)} memories")
        return dict(
            NUM_MEMS=len(self.memories),
            MBIST_ADDR_WIDTH=max(memory.addr_width for memory in self.memories),
            MEM_ADDR_WIDTH=[memory.addr_width for memory in self.memories],
            MEM_DOMAIN=[memory.domain for memory in self.memories],
            MBIST_PIPE=self.mbist_pipe,
        )

    def hdl_parameters(self):
        """Parameters of the testbench top."""
        values = self.params()
        for name, attribute, width in MEMORY_FIELDS:
            values[name] = verilog_literal(pack_field(self.memories, attribute, width),
                                           width * MAX_MEMS)
        for name, (width, total, _, _) in DOMAIN_TABLES.items():
            packed = sum(entry << (width * index) for index, entry in enumerate(values[name]))
            values[name] = verilog_literal(packed, total)
        values["CUT_UNEQUAL"] = self.cut_unequal
        values["CUT_X_CELL"] = self.cut_x_cell
        if self.cut_fault_cell >= 0:
            values["CUT_SA_CELL"] = self.cut_fault_cell
            values["CUT_SA_VALUE"] = self.cut_fault_value
        values["X_MODE"] = self.x_mode
        values["X_SEED"] = self.x_seed
        return values


# The CUT of a wide build becomes some million lines of C++, which takes over ten
# minutes at the default -Os. Split it for a parallel make and compile it without
# optimization, because these builds run only a few thousand cycles.
SPLIT_ARGS = ("--output-split", "20000", "--output-split-cfuncs", "2000", "-CFLAGS", "-O0")

# Compile a build without optimization when it runs a few short groups. A small build takes
# about 250 s of CPU time to compile at -Os and 75 s at -O0, and its groups run about 1.5
# times as long at -O0.
UNOPTIMIZED_ARGS = ("-CFLAGS", "-O0")


REFERENCE_OVERRIDES = dict(
    NUM_CHAINS=64, MAX_CHAIN_LEN=128, NUM_CHANNELS=4, NUM_DOMAINS=4, PRPG_WIDTH=32, MISR_WIDTH=32,
    NUM_SESSIONS=4, NUM_SEEDS=8, GOLDEN_DEPTH=32, NUM_TP_CTRL=16, NUM_TP_OBS=16)


# Testbench memories of the small and large builds, with the specification's address
# widths and domains. The small build's memory 1 has 16-bit words, one spare row and two
# spare columns and 512 rows, the shape of the design review's fault map.
SMALL_MEMORIES = (
    Memory(12, 0, 32, col_mux=4, read_latency=2, spare_rows=2, spare_cols=1),
    Memory(10, 1, 16, col_mux=2, read_latency=1, spare_rows=1, spare_cols=2),
    Memory(8, 0, 8, col_mux=1, read_latency=2, spare_rows=2, spare_cols=2),
    Memory(6, 1, 12, col_mux=8, read_latency=1, spare_rows=1, spare_cols=0),
)
LARGE_MEMORIES = tuple(
    Memory(addr_width, index % 8, data_width, col_mux=col_mux, read_latency=1 + index % 2,
           spare_rows=index % 5, spare_cols=index % 3)
    for index, (addr_width, data_width, col_mux) in enumerate([
        (14, 64, 8), (12, 32, 4), (10, 16, 2), (8, 8, 1), (14, 128, 4), (12, 24, 8),
        (10, 40, 1), (8, 72, 2), (11, 16, 4), (9, 4, 1), (7, 36, 2), (5, 20, 8),
        (13, 32, 2), (6, 128, 1), (4, 8, 4), (12, 96, 8)]))

# Sweep memories, between them at both ends of every range
ONE_MEMORY = (Memory(4, 0, 4, col_mux=1, read_latency=1, spare_rows=0, spare_cols=0),)
DEEP_MEMORIES = (
    Memory(16, 1, 128, col_mux=8, read_latency=2, spare_rows=4, spare_cols=2),
    Memory(4, 0, 4, col_mux=2, read_latency=1, spare_rows=3, spare_cols=1),
)
SIXTEEN_MEMORIES = tuple(
    Memory(4 + index % 5, index % 8, [4, 128, 9, 33, 64, 17, 100, 5][index % 8],
           col_mux=[1, 2, 4, 8][index % 4], read_latency=1 + (index // 4) % 2,
           spare_rows=index % 5, spare_cols=(index // 2) % 3)
    for index in range(16))
THREE_MEMORIES = (
    Memory(7, 2, 16, col_mux=4, read_latency=2, spare_rows=4, spare_cols=0),
    Memory(5, 0, 128, col_mux=1, read_latency=1, spare_rows=0, spare_cols=2),
    Memory(6, 1, 6, col_mux=8, read_latency=2, spare_rows=1, spare_cols=1),
)
FIVE_MEMORIES = (
    Memory(9, 3, 20, col_mux=2, read_latency=1, spare_rows=2, spare_cols=2),
    Memory(4, 1, 4, col_mux=4, read_latency=2, spare_rows=4, spare_cols=1),
    Memory(8, 0, 48, col_mux=8, read_latency=2, spare_rows=3, spare_cols=0),
    Memory(6, 2, 128, col_mux=1, read_latency=1, spare_rows=0, spare_cols=1),
    Memory(5, 3, 10, col_mux=2, read_latency=1, spare_rows=1, spare_cols=2),
)


def sweep(name, memories, mbist_pipe, **overrides):
    return Build(name, "rtl/bdf_lbist.f", overrides, build_args=SPLIT_ARGS, memories=memories,
                 mbist_pipe=mbist_pipe)


BUILDS = {
    build.name: build
    for build in [
        Build("small", "rtl/bdf_lbist_small.f", memories=SMALL_MEMORIES),
        Build("small_cpu", "rtl/bdf_lbist_small.f", cpu_in_cut=1, build_args=UNOPTIMIZED_ARGS,
              memories=SMALL_MEMORIES),
        Build("unequal", "rtl/bdf_lbist_small.f", cut_unequal=1, cut_x_cell=1,
              build_args=UNOPTIMIZED_ARGS, memories=SMALL_MEMORIES),
        Build("large", "rtl/bdf_lbist_large.f", build_args=SPLIT_ARGS, single_run=True,
              memories=LARGE_MEMORIES, mbist_pipe=2),
        Build("reference", "rtl/bdf_lbist.f", REFERENCE_OVERRIDES, build_args=UNOPTIMIZED_ARGS,
              memories=SMALL_MEMORIES),
        Build("reference_cut", "rtl/bdf_lbist.f", REFERENCE_OVERRIDES, ref_cut=True,
              memories=SMALL_MEMORIES),
        Build("reference_x", "rtl/bdf_lbist.f", REFERENCE_OVERRIDES, ref_cut=True,
              x_mode=X_UNKNOWN, simulator="icarus", memories=SMALL_MEMORIES),
        replace(Build("small_pipe2", "rtl/bdf_lbist_small.f", build_args=UNOPTIMIZED_ARGS,
                      memories=SMALL_MEMORIES), mbist_pipe=2),

        # Eight domains whose longest chains differ, for the pattern period of a run of
        # one domain
        replace(sweep("eight_domains", ONE_MEMORY, 1, NUM_CHAINS=16, MAX_CHAIN_LEN=64, NUM_CHANNELS=2,
                      NUM_DOMAINS=8, PRPG_WIDTH=32, MISR_WIDTH=32, NUM_SESSIONS=2, NUM_SEEDS=4,
                      GOLDEN_DEPTH=16, NUM_TP_CTRL=8, NUM_TP_OBS=8),
                cut_unequal=1, build_args=UNOPTIMIZED_ARGS,
                domain_tables=dict(DOMAIN_CHAIN_LEN=[64, 56, 48, 40, 64, 56, 48, 40])),
        sweep("two_cells", ONE_MEMORY, 4, NUM_CHAINS=1, MAX_CHAIN_LEN=2, NUM_CHANNELS=1, NUM_DOMAINS=1,
              PRPG_WIDTH=16, MISR_WIDTH=16, NUM_SESSIONS=1, NUM_SEEDS=1, GOLDEN_DEPTH=16,
              NUM_TP_CTRL=0, NUM_TP_OBS=0),
        sweep("long_chains", DEEP_MEMORIES, 3, NUM_CHAINS=2, MAX_CHAIN_LEN=4096, NUM_CHANNELS=1, NUM_DOMAINS=2,
              PRPG_WIDTH=64, MISR_WIDTH=16, NUM_SESSIONS=1, NUM_SEEDS=1, GOLDEN_DEPTH=1,
              NUM_TP_CTRL=1, NUM_TP_OBS=1),
        sweep("wide", SIXTEEN_MEMORIES, 2, NUM_CHAINS=512, MAX_CHAIN_LEN=2, NUM_CHANNELS=16, NUM_DOMAINS=8,
              PRPG_WIDTH=64, MISR_WIDTH=64, NUM_SESSIONS=8, NUM_SEEDS=64, GOLDEN_DEPTH=1024,
              NUM_TP_CTRL=256, NUM_TP_OBS=256),
        sweep("narrow_ring", THREE_MEMORIES, 1, NUM_CHAINS=512, MAX_CHAIN_LEN=31, NUM_CHANNELS=4, NUM_DOMAINS=3,
              PRPG_WIDTH=16, MISR_WIDTH=16, NUM_SESSIONS=2, NUM_SEEDS=4, GOLDEN_DEPTH=8,
              NUM_TP_CTRL=1, NUM_TP_OBS=0),
        sweep("middle", FIVE_MEMORIES, 3, NUM_CHAINS=100, MAX_CHAIN_LEN=300, NUM_CHANNELS=5, NUM_DOMAINS=4,
              PRPG_WIDTH=40, MISR_WIDTH=24, NUM_SESSIONS=3, NUM_SEEDS=20, GOLDEN_DEPTH=100,
              NUM_TP_CTRL=37, NUM_TP_OBS=5),

        # Diagnostic re-run builds, each with one stuck cell in the CUT
        Build("rerun_small", "rtl/bdf_lbist_small.f", cut_fault_cell=5 * 256 + 100,
              cut_fault_value=1, build_args=UNOPTIMIZED_ARGS, memories=SMALL_MEMORIES),
        Build("rerun_large", "rtl/bdf_lbist_large.f", dict(NUM_CHAINS=64, MAX_CHAIN_LEN=48),
              build_args=SPLIT_ARGS, cut_fault_cell=40 * 48 + 20, cut_fault_value=1,
              memories=LARGE_MEMORIES, mbist_pipe=2),
        replace(sweep("rerun_two_cells", ONE_MEMORY, 1, NUM_CHAINS=1, MAX_CHAIN_LEN=2, NUM_CHANNELS=3,
                      NUM_DOMAINS=1, PRPG_WIDTH=16, MISR_WIDTH=16, NUM_SESSIONS=2, NUM_SEEDS=2,
                      GOLDEN_DEPTH=16, NUM_TP_CTRL=0, NUM_TP_OBS=0),
                cut_fault_cell=0, cut_fault_value=1),
        replace(sweep("rerun_odd_groups", THREE_MEMORIES, 4, NUM_CHAINS=7, MAX_CHAIN_LEN=24, NUM_CHANNELS=3,
                      NUM_DOMAINS=3, PRPG_WIDTH=24, MISR_WIDTH=16, NUM_SESSIONS=2, NUM_SEEDS=4,
                      GOLDEN_DEPTH=8, NUM_TP_CTRL=3, NUM_TP_OBS=0),
                cut_unequal=1, cut_x_cell=1, cut_fault_cell=83, cut_fault_value=0),

        # Large build sizes with 64 chains of up to 96 cells, for runs of one domain at
        # unequal DOMAIN_CHAIN_LEN. The unequal sweep CUT gives domain d chains of
        # 96 - 12 * (d mod 4) cells, and the file list keeps its other domain tables.
        Build("large_domains", "rtl/bdf_lbist_large.f", dict(NUM_CHAINS=64, MAX_CHAIN_LEN=96),
              cut_unequal=1, build_args=SPLIT_ARGS, memories=LARGE_MEMORIES, mbist_pipe=2,
              domain_tables=dict(DOMAIN_CHAIN_LEN=[96, 84, 72, 60, 96, 84, 72, 60])),
    ]
}


# Two-die streaming scan builds, with short chains and one memory per die. The small build
# runs its bus at 32 lanes and the narrow build at one, the two ends of the SSN_WIDTH range.
# The small8 build keeps the 8 lanes that the small file list ships with.
STREAM_TOPLEVEL = "bdf_tb_stream"
STREAM_SOURCES = [REPO_ROOT / "dv" / "top" / "bdf_tb_stream.v"]


@dataclass(frozen=True)
class StreamBuild:
    """Two dies on one bus, die 0 first from the tester, each with a build of its own."""

    name: str
    dies: Tuple[Build, Build]
    build_args: tuple = ()

    @classmethod
    def twins(cls, build):
        return cls(build.name, (build, build), build.build_args)

    @property
    def mixed(self):
        return self.dies[0] != self.dies[1]

    @property
    def simulator(self):
        simulators = {die.simulator for die in self.dies}
        if len(simulators) != 1:
            raise ValueError(f"stream build {self.name} mixes simulators {sorted(simulators)}")
        return simulators.pop()

    def sources(self):
        """RTL and testbench sources and include folders of both dies."""
        sources, includes = [], []
        for die in self.dies:
            die_sources, die_includes, _ = die.sources()
            sources += [source for source in die_sources if source not in sources]
            includes += [folder for folder in die_includes if folder not in includes]
        return sources, includes

    def defines(self):
        defines = {}
        for die in self.dies:
            defines.update(die.defines())
        return defines

    def hdl_parameters(self):
        """Parameters of the two-die bench: each die's own under D0_ and D1_, and the width
        of the bus that they share."""
        values = {}
        widths = set()
        for index, die in enumerate(self.dies):
            parameters = die.hdl_parameters()
            widths.add(parameters.pop("SSN_WIDTH", None))
            values.update({f"D{index}_{name}": value for name, value in parameters.items()})
        if len(widths) != 1:
            raise ValueError(f"stream build {self.name}: the dies differ in SSN_WIDTH {widths}")
        width = widths.pop()
        if width is not None:
            values["SSN_WIDTH"] = width
        return values


# A package's large die first on the bus and its small die after it, both at the 8 lanes
# they ship with. The large die keeps 16 channels, 8 domains and the 64-bit ring and MISR
# on 64 chains of 16 cells. Keep the small die's chains at 38 cells or more, because the
# bandwidth rule refuses its top-up sessions at DIV 4 below that on the 3-cycle packet
# that both in parts need.
MIXED_LARGE = Build("stream_mixed_large", "rtl/bdf_lbist_large.f",
                    dict(NUM_CHAINS=64, MAX_CHAIN_LEN=16), memories=ONE_MEMORY, mbist_pipe=2)
MIXED_SMALL = Build("stream_mixed_small", "rtl/bdf_lbist_small.f", dict(MAX_CHAIN_LEN=64),
                    memories=ONE_MEMORY)

STREAM_BUILDS = {
    build.name: build
    for build in [
        StreamBuild.twins(Build("stream_small", "rtl/bdf_lbist_small.f",
                                dict(MAX_CHAIN_LEN=16, SSN_WIDTH=32), memories=ONE_MEMORY)),
        StreamBuild.twins(Build("stream_small8", "rtl/bdf_lbist_small.f", dict(MAX_CHAIN_LEN=16),
                                build_args=UNOPTIMIZED_ARGS, memories=ONE_MEMORY)),
        StreamBuild.twins(Build("stream_narrow", "rtl/bdf_lbist.f",
                                dict(NUM_CHAINS=4, MAX_CHAIN_LEN=4, NUM_CHANNELS=2, NUM_DOMAINS=2,
                                     PRPG_WIDTH=16, MISR_WIDTH=16, NUM_SESSIONS=2, NUM_SEEDS=2,
                                     GOLDEN_DEPTH=16, NUM_TP_CTRL=0, NUM_TP_OBS=0, SSN_WIDTH=1),
                                build_args=UNOPTIMIZED_ARGS, memories=ONE_MEMORY)),
        StreamBuild("stream_mixed", (MIXED_LARGE, MIXED_SMALL), UNOPTIMIZED_ARGS),
    ]
}
