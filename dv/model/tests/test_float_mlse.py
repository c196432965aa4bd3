# =============================================================================
# test_float_mlse.py : floating-point Viterbi checks
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import float_mlse  # noqa: E402
import learn_table  # noqa: E402


def register_exchange_viterbi(samples, table, memory):
    """One symbol a step, survivors kept as bit lists, lowest index wins ties."""
    states = 2 ** memory
    metric = [0.0] * states
    survivor = [[] for _ in range(states)]
    for k in range(len(samples) // 2):
        x0, x1 = samples[2 * k], samples[2 * k + 1]
        new_metric, new_survivor = [], []
        for state in range(states):
            best, best_from = None, None
            for oldest in (0, 1):
                pattern = 2 * state + oldest
                previous = pattern % states
                value = metric[previous] + (x0 - table[pattern][0]) ** 2 + (x1 - table[pattern][1]) ** 2
                if best is None or value < best:
                    best, best_from = value, previous
            new_metric.append(best)
            new_survivor.append(survivor[best_from] + [state >> (memory - 1)])
        metric, survivor = new_metric, new_survivor
    return np.array(survivor[int(np.argmin(metric))], dtype=np.uint8)


def isi_samples(bits, table, memory, delay, noise, seed):
    pattern = learn_table.pattern_indices(bits, memory, delay, len(bits))
    pattern = np.where(pattern < 0, 0, pattern)
    rng = np.random.default_rng(seed)
    return (table[pattern] + noise * rng.standard_normal((len(bits), 2))).reshape(-1)


@pytest.mark.parametrize("memory", [2, 3, 4, 5])
def test_matches_register_exchange_reference(memory):
    rng = np.random.default_rng(memory)
    table = rng.normal(0.0, 20.0, size=(2 ** (memory + 1), 2))
    samples = rng.normal(0.0, 25.0, size=2 * 301)
    expected = register_exchange_viterbi(samples.tolist(), table.tolist(), memory)
    for step_bits in range(1, memory + 1):
        assert np.array_equal(float_mlse.viterbi(samples, table, memory, step_bits), expected)


def test_batch_equals_single_runs():
    rng = np.random.default_rng(21)
    tables = rng.normal(0.0, 20.0, size=(3, 16, 2))
    samples = rng.normal(0.0, 25.0, size=(3, 2 * 1000))
    batch = float_mlse.viterbi(samples, tables, 3)
    for index in range(3):
        assert np.array_equal(batch[index], float_mlse.viterbi(samples[index], tables[index], 3))


@pytest.mark.parametrize("memory", [2, 3, 5])
def test_known_isi_channel_decodes_every_delay(memory):
    rng = np.random.default_rng(30 + memory)
    bits = rng.integers(0, 2, size=20001).astype(np.uint8)
    table = rng.normal(0.0, 30.0, size=(2 ** (memory + 1), 2))
    for delay in range(memory + 1):
        samples = isi_samples(bits, table, memory, delay, 0.1, seed=delay)
        learned = float_mlse.representatives(bits, samples, memory, delay, slice(0, 5000))
        assert np.abs(learned - table).max() < 0.1
        decisions = float_mlse.equalize(bits, samples, memory, delay, 5000)
        # the samples of the first and last L symbols stand on made-up bits
        last = len(bits) - 2 * memory
        assert float_mlse.count_errors(bits, decisions, delay, memory, last) == (0, last - memory)


def test_threshold_fails_where_trellis_does_not():
    # the sample of symbol k is dominated by t(k-1), so a threshold on it
    # errs about half the time against t(k)
    rng = np.random.default_rng(40)
    bits = rng.integers(0, 2, size=20000).astype(np.uint8)
    pattern = np.arange(8)
    level = 40.0 * ((pattern >> 1) & 1) - 20.0 + 5.0 * (pattern >> 2) - 3.0 * (pattern & 1)
    table = np.stack([level, level + 1.0], axis=1)
    samples = isi_samples(bits, table, 2, 0, 1.0, seed=1)
    threshold = float_mlse.threshold_decisions(samples, 0)
    errors, compared = float_mlse.count_errors(bits, threshold, 0, 2, None)
    assert errors > 0.3 * compared
    decisions = float_mlse.equalize(bits, samples, 2, 0, 4000)
    assert float_mlse.count_errors(bits, decisions, 0, 2, None)[0] == 0


def test_count_errors_alignment():
    bits = np.array([0, 1, 1, 0, 1, 0, 0, 1], dtype=np.uint8)
    assert float_mlse.count_errors(bits, bits[2:].tolist() + [1, 1], 2) == (0, 6)
    assert float_mlse.count_errors(bits, bits, 1) == (5, 7)


def test_bad_memory_refused():
    with pytest.raises(ValueError):
        float_mlse.viterbi(np.zeros(20), np.zeros((128, 2)), 6)
