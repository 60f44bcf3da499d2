# Coverage and toggle targets

import numpy as np
import pytest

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

