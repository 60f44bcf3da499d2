# Top-up encoding measurement

import argparse
import os
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path
from typing import List, Optional

import numpy as np

from dv.model import regs, ring, solver
from dv.model.build_params import REFERENCE, SMALL_BUILD
from dv.model.lbist_model import LbistModel
from dv.model.regs import Globals, Session

BUILDS = {"reference": REFERENCE, "small": SMALL_BUILD}
TARGET = 0.95
TOPUP_MODES = (regs.MODE_BIST, regs.MODE_TOPUP)
DIV_SELECTS = {div: select for select, div in regs.DIV_VALUES.items()}


def progress(message):
    print(f"[encoding] {message}", flush=True)


def random_cube(rng, params, care_bits):
    """Care bits (chain, cell, value) on distinct cells of full-length chains."""
    length = params["MAX_CHAIN_LEN"]
    cells = rng.choice(params["NUM_CHAINS"] * length, care_bits, replace=False)
    values = rng.integers(0, 2, care_bits)
    return [(int(c) // length, int(c) % length, int(v)) for c, v in zip(cells, values)]


class HoldCut:
    """Captures nothing, so every cell keeps its load."""

    def capture(self, states, slots, tp_ctrl, tp_obs):
        return np.asarray(states, dtype=np.uint8).copy()


@dataclass
class EncodingResult:
    params: dict
    init: int
    cubes: int
    care_bits: int
    target: Optional[float] = TARGET
    div: int = 2
    solved: int = 0
    checked_cubes: int = 0
    checked_bits: int = 0
    mismatch_count: int = 0
    mismatches: List[str] = field(default_factory=list)
    seconds: float = 0.0

    @property
    def fraction(self):
        return self.solved / self.cubes if self.cubes else 0.0

    @property
    def passed(self):
        met = self.target is None or self.fraction >= self.target
        return met and not self.mismatch_count and self.checked_cubes > 0


def check_decompression(params, init, solved, result, div=2):
    """Load the solved cubes through a top-up session of the model and compare care bits."""
    model = LbistModel(params, modes=TOPUP_MODES)
    length = params["MAX_CHAIN_LEN"]
    session = Session(mode=regs.MODE_TOPUP, domains=1, patterns=len(solved), init=init,
                      channel_words=[words for _, words in solved])
    run = Globals(sessions=1, div_sel=DIV_SELECTS[div])
    trace = model.run(run, [session], HoldCut(), compare=False).sessions[0].trace
    for pattern, (cube, _) in enumerate(solved):
        for chain, cell, value in cube:
            loaded = int(trace.loaded_states[pattern, chain * length + cell])
            result.checked_bits += 1
            if loaded != value:
                result.mismatch_count += 1
                result.mismatches.append(f"cube {pattern}: chain {chain} cell {cell} loaded "
                                         f"{loaded}, care bit {value}")
        result.checked_cubes += 1


def measure(cubes, care_bits, seed=1, check=100, params=REFERENCE, init=0, div=2):
    """First-solve fraction of random cubes, with a sample decompressed by the model."""
    topup = solver.TopUpSolver(params, init, div)
    target = TARGET if params is REFERENCE else None
    result = EncodingResult(params, topup.init, cubes, care_bits, target, div)
    rng = np.random.default_rng(seed)
    sample = []
    start = time.perf_counter()
    for index in range(cubes):
        cube = random_cube(rng, params, care_bits)
        try:
            solution = topup.solve(care_cells=cube, rng=rng)
        except solver.Unsolvable:
            solution = None
        if solution is not None:
            result.solved += 1
            if len(sample) < check:
                sample.append((cube, solution.words))
        if (index + 1) % 100 == 0:
            progress(f"{index + 1} cubes, {result.solved} solved on the first solve")
    result.seconds = time.perf_counter() - start
    if sample:
        check_decompression(params, init, sample, result, div)
    progress(f"{result.checked_cubes} solved cubes decompressed by the model, "
             f"{result.checked_bits} care bits, {result.mismatch_count} mismatches")
    return result


def report_text(result):
    p = result.params
    verdict = "pass" if result.passed else "fail"
    target = "none, the target is set for the reference configuration" \
        if result.target is None else f"at least {100 * result.target:.0f}%"
    rows = [
        ("Configuration", f"{p['NUM_CHAINS']} chains of {p['MAX_CHAIN_LEN']} cells, "
                          f"{p['NUM_CHANNELS']} channels, PRPG_WIDTH {p['PRPG_WIDTH']}, "
                          f"DIV {result.div}, INIT_eff {result.init}"),
        ("Random cubes", f"{result.cubes} of {result.care_bits} care bits"),
        ("Solved on the first solve", f"{result.solved} ({100 * result.fraction:.1f}%)"),
        ("Target", target),
        ("Cubes decompressed by the model", f"{result.checked_cubes}, {result.checked_bits} "
                                            f"care bits, {result.mismatch_count} mismatches"),
        ("Solve time", f"{1000 * result.seconds / max(1, result.cubes):.0f} ms per cube"),
        ("Result", verdict),
    ]
    lines = ["Encoding measurement", "====================", "", ".. list-table::",
             "   :header-rows: 1", "", "   * - Item", "     - Value"]
    for name, value in rows:
        lines += [f"   * - {name}", f"     - {value}"]
    return "\n".join(lines) + "\n"


def default_report():
    folder = os.environ.get("BDF_BUILD_DIR")
    root = Path(folder) if folder else ring.REPO_ROOT / "build"
    return root / "encoding" / "report.rst"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Top-up encoding of random test cubes")
    parser.add_argument("--cubes", type=int, default=1000)
    parser.add_argument("--care-bits", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", type=int, default=100,
                        help="solved cubes to decompress through the model")
    parser.add_argument("--report", type=Path, default=None)
    parser.add_argument("--build", choices=sorted(BUILDS), default="reference",
                        help="configuration whose ring and chains are used")
    parser.add_argument("--init", type=int, default=0,
                        help="INIT of the top-up session, 0 for the default")
    parser.add_argument("--div", type=int, choices=sorted(DIV_SELECTS), default=2,
                        help="shift division, which limits the default INIT")
    args = parser.parse_args(argv)
    params = BUILDS[args.build]
    progress(f"{args.cubes} random cubes of {args.care_bits} care bits, {args.build} "
             f"configuration, DIV {args.div}, INIT {args.init or 'default'}")
    result = measure(args.cubes, args.care_bits, args.seed, args.check, params, args.init,
                     args.div)
    text = report_text(result)
    path = args.report or default_report()
    if args.report is None and (args.build != "reference" or args.init or args.div != 2):
        path = path.with_name(f"report_{args.build}_div{args.div}_init{result.init}.rst")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(text)
    print(text, flush=True)
    progress(f"wrote {path}")
    for message in result.mismatches[:5]:
        progress(f"mismatch: {message}")
    if not result.passed:
        progress(f"first-solve fraction {100 * result.fraction:.1f}% against the target of "
                 f"{100 * TARGET:.0f}%, or a decompression mismatch")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
