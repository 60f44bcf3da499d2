# Coverage and toggle targets

import numpy as np
import pytest

from dv.model import cut_sim
from dv.targets import faults, toggle
from dv.targets import reference as ref

# Fault sites of the pytest sample, so that the run stays under a minute on 2 cores
TEST_SAMPLE = 1000


@pytest.fixture(scope="module")
def toggle_measurement():
    measurement = toggle.measure()
    print(toggle.report(measurement), flush=True)
    return measurement


@pytest.fixture(scope="module")
def fault_sample():
    configurations = [(ref.HEADLINE_CONFIGURATION, ref.HEADLINE_TEST_POINTS)]
    measurement = faults.measure(sample=TEST_SAMPLE, workers=2, configurations=configurations)
    print(faults.report(measurement), flush=True)
    return faults.headline(measurement)


def shifted_toggles(responses, slices):
    """Cell toggles counted by shifting the chain one pulse at a time."""
    total = 0
    for start, incoming in zip(responses, slices):
        state = start.copy()
        for bit in incoming:
            following = np.concatenate([[bit], state[:-1]])
            total += int((following != state).sum())
            state = following
    return total


@pytest.mark.parametrize("length", [1, 2, 5, 9, 12])
def test_toggle_count_matches_shift(length):
    rng = np.random.default_rng(length)
    shifts = 12
    responses = rng.integers(0, 2, size=(4, length), dtype=np.uint8)
    slices = rng.integers(0, 2, size=(4, shifts), dtype=np.uint8)
    assert toggle.chain_toggles(responses, slices) == shifted_toggles(responses, slices)


def test_toggle_target(toggle_measurement):
    row = toggle.target_row(toggle_measurement)
    assert row["rtl_pulses"] == row["model_pulses"], \
        f"{row['rtl_pulses']} shift pulses counted, {row['model_pulses']} expected"
    assert row["rtl"] <= toggle.TOGGLE_TARGET, \
        f"shift toggle {row['rtl']:.2%} at fill {row['name']} is above {toggle.TOGGLE_TARGET:.0%}"


def test_toggle_matches_model(toggle_measurement):
    found = toggle.problems(toggle_measurement)
    assert not found, "; ".join(found)


def test_throttled_toggle_matches_model(toggle_measurement):
    found = toggle.throttle_problems(toggle_measurement)
    assert not found, "; ".join(found)


def test_stuck_at_coverage(fault_sample):
    result = fault_sample
    assert result["stuck_at"] >= faults.STUCK_AT_TARGET, \
        f"stuck-at coverage {result['stuck_at']:.2%} +- {result['stuck_at_margin']:.2%} over " \
        f"{result['sites']} sampled sites is below {faults.STUCK_AT_TARGET:.0%}"


def test_transition_coverage(fault_sample):
    result = fault_sample
    assert result["transition"] >= faults.TRANSITION_TARGET, \
        f"transition coverage {result['transition']:.2%} +- {result['transition_margin']:.2%} " \
        f"over {result['sites']} sampled sites is below {faults.TRANSITION_TARGET:.0%}"


def test_dynamic_mask_hides_only_the_x_cells_and_fewer_cells():
    reference = ref.Reference(batch=64, tag="test_targets")
    mask_seed, xslices, observed = reference.dynamic_mask(trials=256)
    x_indices, pairs = reference.x_cells()
    assert sorted({t for _, t in pairs}) == xslices
    assert not observed[x_indices].any()
    assert observed.mean() > reference.observed_cells().mean()

    # The model must accept a whole session of these masks with real X at the cells
    s = ref.session(4, 4, mask_seed=mask_seed, xslices=xslices)
    run = reference.globals()
    run.static_mask = 0
    result = reference.model.run(run, [s], reference.cut, compare=False)
    assert result.sessions[0].signatures



# Run of one domain on a small sweep netlist

SWEEP = dict(NUM_CHAINS=4, MAX_CHAIN_LEN=6, NUM_DOMAINS=2, NUM_TP_CTRL=2, NUM_TP_OBS=1)
SWEEP_PATTERNS = 64
SWEEP_SLOTS = 2
DIRECT_FAULTS = 60


def progress(message):
    print(f"[test_targets] {message}", flush=True)


@pytest.fixture(scope="module")
def sweep_cut():
    model = cut_sim.SweepCutModel(SWEEP["NUM_CHAINS"], SWEEP["MAX_CHAIN_LEN"],
                                  SWEEP["NUM_DOMAINS"], num_tp_ctrl=SWEEP["NUM_TP_CTRL"])
    cut = cut_sim.CutSim(cut_sim.sweep_cut_netlist(**SWEEP), model.chain_lengths,
                         model.chain_domains, batch=SWEEP_PATTERNS)
    return cut, cut.fault_sim()


def domain_loads(cut, domain, seed):
    """Random loads of a run of domain, with every other domain's cells at X."""
    rng = np.random.default_rng(seed)
    loads = rng.integers(0, 2, size=(SWEEP_PATTERNS, cut.num_cells)).astype(np.uint8)
    loads[:, cut.cell_domain != domain] = cut_sim.X
    return loads


def direct_responses(cut, inputs, state, slots, site, stuck):
    """Flop states after the slots, [flops, patterns] of 0, 1 and X, by kyupy's own
    injection of a stuck-at fault (site -1 for none) into every frame."""
    from kyupy import logic, logic_sim
    sim = logic_sim.LogicSim4V(cut.circuit, sims=state.shape[1], strip_forks=False)
    kernel = getattr(logic_sim.c_prop_4v_cpu, "py_func", logic_sim.c_prop_4v_cpu)
    to_mv = np.array([logic.ZERO, logic.ONE, logic.UNKNOWN], dtype=np.uint8)
    num_io = len(cut.circuit.io_nodes)
    flop_domain = cut.cell_domain[cut.flop_cell]
    state = state.copy()
    for slot in slots:
        sim.s_assign[:] = logic.UNKNOWN
        for position, node in enumerate(cut.circuit.io_nodes):
            value = inputs.get(node.name, cut_sim.X)
            if isinstance(value, np.ndarray):
                value = value.astype(np.uint8)
            sim.s_assign[position] = to_mv[value]
        sim.s_assign[num_io:] = to_mv[state]
        sim.s_to_c()
        kernel(sim.ops, sim.c_locs, sim.c, int(site), sim._full_mask, int(stuck), sim.tmp_idx,
               sim.tmp2_idx)
        sim.c_to_s()
        result = sim.s_result[num_io:]
        captured = np.where(result == logic.ONE, 1, np.where(result == logic.ZERO, 0, cut_sim.X))
        update = np.isin(flop_domain, list(slot))
        state[update] = captured[update]
    return state


def direct_detections(cut, loads, domain, tp_ctrl, faults_to_check, seed):
    """Stuck-at detection in a run of domain by capture or by one shift cycle, observing
    only the domain's cells, with scan-in values drawn as the fault simulator draws them."""
    own = cut.cell_domain[cut.flop_cell] == domain
    state = loads[:, cut.flop_cell].T
    capture_inputs = cut._port_inputs(cut_sim.ZERO, tp_ctrl, 0, None, domain)
    shift_inputs = cut._port_inputs(cut_sim.ONE, tp_ctrl, 0, None, domain)
    rng = np.random.default_rng(seed)
    for chain in range(cut.num_chains):
        shift_inputs[f"si[{chain}]"] = rng.integers(0, 2, size=len(loads)).astype(bool)
    steps = [(capture_inputs, [{domain}] * SWEEP_SLOTS), (shift_inputs, [{domain}])]
    goods = [direct_responses(cut, inputs, state, frames, -1, 0)[own] for inputs, frames in steps]
    found = []
    for site, stuck in faults_to_check:
        hit = False
        for (inputs, frames), good in zip(steps, goods):
            faulty = direct_responses(cut, inputs, state, frames, site, stuck)[own]
            hit |= bool(((good != faulty) & (good != cut_sim.X) & (faulty != cut_sim.X)).any())
        found.append(hit)
    return np.array(found)


@pytest.mark.parametrize("domain", [0, 1])
def test_run_of_one_domain_counts_only_its_own_faults(sweep_cut, domain):
    cut, fault_sim = sweep_cut
    logic, isolated = faults.domain_faults(fault_sim, domain)
    outside = np.setdiff1d(fault_sim.sites, np.concatenate([logic, isolated]))
    progress(f"domain {domain}: {len(logic)} logic, {len(isolated)} isolated and "
             f"{len(outside)} other sites")
    assert len(logic) and len(isolated) and len(outside)

    # Simulate every fault of the netlist in a run of the domain
    tp_ctrl = 1 << domain
    loads = domain_loads(cut, domain, seed=domain)
    observe = np.broadcast_to(cut.cell_domain == domain, loads.shape)
    sites = np.repeat(fault_sim.sites, 4)
    kinds = np.tile(np.arange(4), len(fault_sim.sites))
    report = fault_sim.run(loads, [{domain}] * SWEEP_SLOTS, observe, tp_ctrl, 0, seed=7,
                           faults=(sites, kinds), domain=domain)
    detected = report["detected"]
    elsewhere = np.isin(sites, outside)
    progress(f"domain {domain}: {detected[np.isin(sites, logic)].mean():.2%} of its logic "
             f"faults detected, {detected[elsewhere].sum()} of {elsewhere.sum()} other faults")
    assert not detected[elsewhere].any(), "a fault outside the domain is counted as detected"
    assert detected[np.isin(sites, logic)].mean() > 0.5

    # Check the numpy cone loop against the compiled kernel
    python = fault_sim.run(loads, [{domain}] * SWEEP_SLOTS, observe, tp_ctrl, 0, seed=7,
                           faults=(sites, kinds), domain=domain, engine="python")
    assert np.array_equal(python["detected"], detected)

    # The same outside faults must be detectable in a whole-chip run, or the check is empty
    whole = np.random.default_rng(9).integers(0, 2, size=loads.shape).astype(np.uint8)
    everything = fault_sim.run(whole, [{0, 1}] * SWEEP_SLOTS, None, 0b11, 0, seed=7,
                               faults=(sites[elsewhere], kinds[elsewhere]))
    assert everything["detected"].any()

    # A sample of stuck-at results must match kyupy's own fault injection
    picked = np.random.default_rng(domain).choice(np.flatnonzero(kinds < 2), size=DIRECT_FAULTS,
                                                   replace=False)
    expected = direct_detections(cut, loads, domain, tp_ctrl,
                                 list(zip(sites[picked], kinds[picked])), seed=7)
    progress(f"domain {domain}: {DIRECT_FAULTS} stuck-at faults simulated directly, "
             f"{expected.sum()} detected")
    assert expected.any() and not expected.all()
    differ = [(int(sites[i]), int(kinds[i])) for i in picked[expected != detected[picked]]]
    assert not differ, f"(site, stuck value) detected differently by a direct simulation: {differ}"
