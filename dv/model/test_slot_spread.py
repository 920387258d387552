from collections import Counter

import numpy as np
import pytest

import slot_spread as study


def test_lfsr_cycle_holds_every_offset_equally():
    offsets = study.lfsr_offsets(2 * study.LFSR_CYCLE)
    assert list(offsets[: study.LFSR_CYCLE]) == list(offsets[study.LFSR_CYCLE:])
    assert Counter(offsets[: study.LFSR_CYCLE].tolist()) == {a: 51 for a in range(-2, 3)}
    assert np.gcd(study.LFSR_CYCLE, study.POSITIONS) == 1


def test_offset_words():
    assert study.OFFSET_WORDS == {-2: -205, -1: -102, 0: 0, 1: 102, 2: 205}


def test_canceller_learns_a_fixed_pattern_and_keeps_the_mean():
    canceller = study.Canceller()
    pattern = [1 if position in (3, 4, 16) else 0 for position in range(study.POSITIONS)]
    for update in range(200 * study.POSITIONS):
        position = update % study.POSITIONS
        canceller.start()
        canceller.learn(position, pattern[position], 0)
    mean = sum(pattern) / study.POSITIONS
    for position in range(study.POSITIONS):
        corrected = pattern[position] - int(canceller.correction(position)) / 256
        assert corrected == pytest.approx(mean, abs=0.02)


def test_canceller_ignores_large_errors():
    canceller = study.Canceller()
    for update in range(50 * study.POSITIONS):
        canceller.start()
        canceller.learn(update % study.POSITIONS, 3 if update % 2 else -3, 0)
    assert not canceller.table.any()


def test_design_as_is_exceeds_the_trim_reach():
    assert study.sweep_spread("as is", 8, 9)[0] > study.TRIM_REACH


@pytest.mark.parametrize("phases", range(1, 9))
def test_chosen_sweep_inside_the_trim_reach_with_room(phases):
    assert study.sweep_worst(study.CHOSEN, phases) <= study.SWEEP_BOUND


@pytest.mark.parametrize("phases, sample_phase", [(3, 8), (3, 0), (8, 8)])
def test_chosen_loop_inside_the_bound(phases, sample_phase):
    for pipeline in study.PIPELINES:
        assert study.loop_spread(study.CHOSEN, phases, pipeline, 37.5, sample_phase) <= study.SPREAD_BOUND
