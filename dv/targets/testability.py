# Random-pattern testability of the reference CUT

import argparse
import time

import numpy as np

from dv.model import cut_sim
from dv.targets import reference as ref

PATTERNS = 8192
HOLD_LOADS = 1024
HOLD_LIMIT = 0.02
MODULES = {0: "chirp sequencer", 1: "decimation", 2: "CPU"}


def log(message):
    ref.log("testability", message)


class Cop:
    """COP signal probabilities and observabilities of one capture frame.

    Scan cells load 1 with probability 0.5, the ports hold their capture values and
    an observed cell's D is observed with probability 1. A stuck-at fault is random
    pattern resistant when its detection probability is below one in PATTERNS.
    """

    def __init__(self, fault_sim, observed_cells):
        self.fault_sim = fault_sim
        cut = fault_sim.cut
        self.ops = fault_sim.ops
        self.table = ((fault_sim.kinds[:, None] >> np.arange(16)) & 1).astype(np.float64)
        self.levels = fault_sim.level_bounds
        self.observed_d = fault_sim.flop_d[np.asarray(observed_cells, bool)[cut.flop_cell]]
        self.combos = ((np.arange(16)[:, None] >> np.arange(4)) & 1).astype(bool)

    def _weights(self, probabilities, skip=None):
        """Probability of each of the 16 pin combinations, [ops, 16]."""
        weights = np.ones((probabilities.shape[0], 16))
        for pin in range(4):
            if pin == skip:
                continue
            p = probabilities[:, pin][:, None]
            weights *= np.where(self.combos[:, pin][None, :], p, 1.0 - p)
        return weights

    def run(self, tp_ctrl, tp_obs):
        """Detection probability of stuck-at 0 and 1 on every fault site."""
        fs = self.fault_sim
        cut = fs.cut
        one = np.zeros(fs.num_locs)
        one[fs.flop_q] = 0.5
        ports = cut._port_inputs(cut_sim.ZERO, tp_ctrl, tp_obs, None)
        for line, name in zip(fs.pi_locs, fs.pi_names):
            value = ports.get(name, cut_sim.X)
            one[line] = 0.5 if value == cut_sim.X else float(value == cut_sim.ONE)

        # Signal probabilities, level by level
        for start, stop in self.levels:
            ops = self.ops[start:stop]
            weights = self._weights(one[ops[:, 2:6]])
            one[ops[:, 1]] = (weights * self.table[start:stop]).sum(axis=1)

        # Observabilities, from the observed cells back
        miss = np.ones(fs.num_locs)
        miss[self.observed_d] = 0.0
        for start, stop in reversed(self.levels):
            ops = self.ops[start:stop]
            seen = 1.0 - miss[ops[:, 1]]
            table = self.table[start:stop]
            probabilities = one[ops[:, 2:6]]
            for pin in range(4):
                low = ~self.combos[:, pin]
                flip = np.arange(16)[low] | (1 << pin)
                weights = self._weights(probabilities, skip=pin)[:, low]
                sensitive = (weights * np.abs(table[:, low] - table[:, flip])).sum(axis=1)
                np.multiply.at(miss, ops[:, 2 + pin], 1.0 - seen * sensitive)
        observe = 1.0 - miss
        sites = fs.sites
        return one[sites] * observe[sites], (1.0 - one[sites]) * observe[sites]

    def resistant(self, tp_ctrl, tp_obs):
        """Bool [sites, 2], stuck-at faults below the detection threshold."""
        sa0, sa1 = self.run(tp_ctrl, tp_obs)
        return np.stack([sa0, sa1], axis=1) < 1.0 / PATTERNS


def nearest_cells(fault_sim):
    """Scan cell whose D each fault site reaches first, -1 where none."""
    cell = np.full(fault_sim.num_locs, -1, dtype=np.int64)
    cell[fault_sim.flop_d] = fault_sim.cut.flop_cell
    for start, stop in reversed(fault_sim.level_bounds):
        ops = fault_sim.ops[start:stop]
        for pin in range(4):
            lines = ops[:, 2 + pin]
            take = (cell[lines] < 0) & (cell[ops[:, 1]] >= 0)
            cell[lines[take]] = cell[ops[take, 1]]
    return cell[fault_sim.sites]


def holding_cells(sim, tp_ctrl, tp_obs):
    """Cells that change in fewer than HOLD_LIMIT of the first capture pulses of random loads.

    Every loaded domain is pulsed once. X cells and the test point cells, which keep
    their value by design, are counted as holding.
    """
    rng = np.random.default_rng(7)
    loads = rng.integers(0, 2, size=(HOLD_LOADS, sim.num_cells), dtype=np.uint8)
    captured = sim.capture(loads, [(0, 1, 2)], tp_ctrl, tp_obs)
    changed = ((captured != loads) & (captured != cut_sim.X)).mean(axis=0)
    return changed < HOLD_LIMIT


def analyse():
    started = time.time()
    reference = ref.Reference(batch=256, tag="testability")
    fault_sim = reference.cut.sim.fault_sim()
    # Observe every cell but the X cells, as dynamic masking does
    observed = np.ones(reference.model.num_cells, dtype=bool)
    observed[cut_sim.ref_x_cells()] = False
    cop = Cop(fault_sim, observed)
    model = reference.model
    total = 2 * len(fault_sim.sites)

    off = cop.resistant(0, 0)
    on = cop.resistant(0xFFFF, 0xFFFF)
    log(f"random-pattern-resistant stuck-at faults: {int(off.sum())} of {total} with every "
        f"test point off, {int(on.sum())} with every test point on")

    # What each point removes alone
    points = []
    for kind, index in [("ctrl", i) for i in range(16)] + [("obs", i) for i in range(16)]:
        tp_ctrl = 1 << index if kind == "ctrl" else 0
        tp_obs = 1 << index if kind == "obs" else 0
        alone = cop.resistant(tp_ctrl, tp_obs)
        points.append((kind, index, int((off & ~alone).sum()), int((~off & alone).sum())))
        log(f"tp_{kind}_en[{index}] alone: {points[-1][2]} resistant faults resolved, "
            f"{points[-1][3]} made resistant")

    # Registers that keep their load through a capture pulse
    chains = np.repeat(np.arange(len(model.chain_lengths)), model.chain_lengths)
    cell_module = np.asarray(model.chain_domains)[chains]
    holding = {}
    for name, (tp_ctrl, tp_obs) in ref.TEST_POINTS.items():
        held = holding_cells(reference.cut.sim, tp_ctrl, tp_obs)
        holding[name] = [int(held[cell_module == domain].sum()) for domain in MODULES]
        log(f"cells holding in {1 - HOLD_LIMIT:.0%} of first capture pulses, test points "
            f"{name}: {int(held.sum())} of {model.num_cells}")

    # Where the faults left with every point on are observed
    cells = nearest_cells(fault_sim)
    left = on.any(axis=1)
    groups = {}
    for cell in cells[left]:
        if cell < 0:
            key = ("unobserved", -1)
        else:
            chain = int(chains[cell])
            key = (MODULES[int(model.chain_domains[chain])], chain)
        groups[key] = groups.get(key, 0) + 1
    ranked = sorted(groups.items(), key=lambda item: -item[1])
    cells_per_module = [int((cell_module == domain).sum()) for domain in MODULES]
    return dict(off=int(off.sum()), on=int(on.sum()), total=total, points=points,
                ranked=ranked, holding=holding, cells=cells_per_module,
                seconds=time.time() - started)


def report(result):
    lines = ["Random-pattern testability of the reference CUT (COP, one capture frame)", "",
             f"Resistant stuck-at faults, detection probability below 1/{PATTERNS}: "
             f"{result['off']} of {result['total']} with every test point off, "
             f"{result['on']} with every test point on", "",
             f"{'Enable':<16} {'Resolved':>9} {'Made resistant':>15}"]
    for kind, index, resolved, made in result["points"]:
        lines.append(f"tp_{kind}_en[{index}]".ljust(16) + f" {resolved:>9} {made:>15}")
    lines += ["", f"Cells that keep their load in at least {1 - HOLD_LIMIT:.0%} of first capture "
              f"pulses, {HOLD_LOADS} random loads", "",
              f"{'Module':<18} {'Cells':>6} {'Points off':>11} {'Points on':>10}"]
    for domain, module in MODULES.items():
        lines.append(f"{module:<18} {result['cells'][domain]:>6} "
                     f"{result['holding']['off'][domain]:>11} {result['holding']['on'][domain]:>10}")
    lines += ["", "Sites still resistant with every point on, by the chain of the first cell "
              "that they reach", "", f"{'Module':<18} {'Chain':>5} {'Sites':>6}"]
    for (module, chain), count in result["ranked"][:12]:
        lines.append(f"{module:<18} {chain:>5} {count:>6}")
    lines.append(f"\nRun time {result['seconds']:.0f} s")
    return "\n".join(lines) + "\n"


def main(argv=None):
    argparse.ArgumentParser(description="COP testability of the reference CUT").parse_args(argv)
    result = analyse()
    text = report(result)
    path = cut_sim.build_dir() / "targets" / "testability.txt"
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(text)
    print(text, end="")
    log(f"written to {path}")
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
